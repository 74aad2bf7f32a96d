// -----------------------------------------------------------------------------
// tb_ram_sp_check.sv : single-port wrapper against an array
// -----------------------------------------------------------------------------
module tb_ram_sp_check #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 576
) (
    input  logic clk,
    input  logic run,
    output logic done
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned NumOps = 4000;

  logic                 ce;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;

  dh_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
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
    bit               written       [Depth];
    bit               read_pending;
    logic [Width-1:0] read_want;
    bit               check_pending;
    logic [Width-1:0] check_want;
    done         = 1'b0;
    ce           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    read_pending = 1'b0;
    wait (run);

    // Fill every word, then random reads and writes
    for (int op = 0; op < Depth + NumOps; op++) begin
      @(negedge clk);
      check_pending = read_pending;
      check_want    = read_want;
      read_pending  = 1'b0;
      ce            = ($urandom_range(0, 7) != 0);
      addr          = AddrWidth'((op < Depth) ? op : $urandom_range(0, Depth - 1));
      we            = (op < Depth) || ($urandom_range(0, 2) == 0);
      wdata         = random_word();
      if (ce && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (ce && written[addr]) begin
        read_pending = 1'b1;
        read_want    = model[addr];
      end

      // The read data must hold while the next access is presented
      #1;
      if (check_pending && (rdata !== check_want)) begin
        $fatal(1, "sp %0dx%0d: read %h, expected %h", Depth, Width, rdata, check_want);
      end
    end
    @(negedge clk);
    ce   = 1'b0;
    done = 1'b1;
  end

endmodule
