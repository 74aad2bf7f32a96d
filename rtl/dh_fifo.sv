// -----------------------------------------------------------------------------
// dh_fifo.sv : registered first-in first-out queue
// -----------------------------------------------------------------------------
module dh_fifo #(
    parameter int unsigned Depth      = 4,
    parameter int unsigned Width      = 8,
    parameter int unsigned PtrWidth   = (Depth > 1) ? unsigned'($clog2(Depth)) : 1,
    parameter int unsigned CountWidth = unsigned'($clog2(Depth + 1))
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push,
    input  logic [     Width-1:0] push_data,
    output logic                  full,
    input  logic                  pop,
    output logic [     Width-1:0] pop_data,
    output logic                  empty,
    output logic [CountWidth-1:0] count
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic push_en;
  logic pop_en;

  assign push_en = push && !full;
  assign pop_en  = pop && !empty;

  // ===========================================================================
  // Pointers and count
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_en) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_en) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_en != pop_en) begin
        count_q <= push_en ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (push_en) begin
      mem_q[write_ptr_q] <= push_data;
    end
  end

  assign pop_data = mem_q[read_ptr_q];
  assign full     = count_q == CountWidth'(Depth);
  assign empty    = count_q == '0;
  assign count    = count_q;

endmodule
