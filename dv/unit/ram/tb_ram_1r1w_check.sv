// -----------------------------------------------------------------------------
// tb_ram_1r1w_check.sv : one-read one-write wrapper against an array
// -----------------------------------------------------------------------------
module tb_ram_1r1w_check #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64
) (
    input  logic clk,
    input  logic run,
    output logic done
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned NumOps = 4000;

  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] rdata;
  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] wmask;

  dh_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .wmask(wmask)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int index = 0; index < Width; index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  initial begin
    logic [Width-1:0] model         [Depth];
    bit               read_pending;
    logic [Width-1:0] read_want;
    bit               check_pending;
    logic [Width-1:0] check_want;
    done         = 1'b0;
    re           = 1'b0;
    we           = 1'b0;
    raddr        = '0;
    waddr        = '0;
    wdata        = '0;
    wmask        = '0;
    read_pending = 1'b0;
    wait (run);

    // Fill every word with all mask bits, then random masked writes and reads
    for (int op = 0; op < Depth + NumOps; op++) begin
      @(negedge clk);
      check_pending = read_pending;
      check_want    = read_want;
      read_pending  = 1'b0;
      we            = (op < Depth) || ($urandom_range(0, 1) == 0);
      waddr         = AddrWidth'((op < Depth) ? op : $urandom_range(0, Depth - 1));
      wdata         = random_word();
      wmask         = (op < Depth) ? '1 : random_word();
      re            = (op >= Depth) && ($urandom_range(0, 3) != 0);
      raddr         = AddrWidth'($urandom_range(0, Depth - 1));
      if (re) begin
        read_pending = 1'b1;
        read_want    = model[raddr];
      end
      if (we) begin
        model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
      end

      // The read data must hold while the next access is presented
      #1;
      if (check_pending && (rdata !== check_want)) begin
        $fatal(1, "1r1w %0dx%0d: read %h, expected %h", Depth, Width, rdata, check_want);
      end
    end
    @(negedge clk);
    re   = 1'b0;
    we   = 1'b0;
    done = 1'b1;
  end

endmodule
