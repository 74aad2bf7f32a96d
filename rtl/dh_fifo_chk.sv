// -----------------------------------------------------------------------------
// dh_fifo_chk.sv : assertions for dh_fifo
// -----------------------------------------------------------------------------
module dh_fifo_chk #(
    parameter int unsigned Depth      = 4,
    parameter int unsigned Width      = 8,
    parameter int unsigned CountWidth = unsigned'($clog2(Depth + 1))
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input logic [     Width-1:0] push_data,
    input logic                  full,
    input logic                  pop,
    input logic [     Width-1:0] pop_data,
    input logic                  empty,
    input logic [CountWidth-1:0] count
);

  // Checks start one cycle after reset so that rst_n stays an asynchronous net
  logic check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Handshake
  // ===========================================================================
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!check_q) push |-> !full)
  else $error("dh_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!check_q) pop |-> !empty)
  else $error("dh_fifo: pop while empty");

  // ===========================================================================
  // Count
  // ===========================================================================
  a_count_range :
  assert property (@(posedge clk) disable iff (!check_q) count <= CountWidth'(Depth))
  else $error("dh_fifo: count past depth");

  a_count_step :
  assert property (@(posedge clk) disable iff (!check_q) 1'b1 |=> count == $past(
      count
  ) + CountWidth'($past(
      push && !full
  )) - CountWidth'($past(
      pop && !empty
  )))
  else $error("dh_fifo: count step");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!check_q) empty == (count == '0))
  else $error("dh_fifo: empty flag");

  a_single_entry :
  assert property (@(posedge clk) disable iff (!check_q)
                   empty && push |=> !empty && pop_data == $past(
      push_data
  ))
  else $error("dh_fifo: first entry lost");

endmodule

bind dh_fifo dh_fifo_chk #(
    .Depth(Depth),
    .Width(Width)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .count    (count)
);
