// -----------------------------------------------------------------------------
// dh_mshr_queue_chk.sv : assertions for dh_mshr_queue
// -----------------------------------------------------------------------------
module dh_mshr_queue_chk #(
    parameter int unsigned Depth      = 8,
    parameter int unsigned NumPush    = 2,
    parameter int unsigned CountWidth = unsigned'($clog2(Depth + 1))
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [   NumPush-1:0] push,
    input logic                  pop,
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

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!check_q) int'(count) + $countones(
      push
  ) - int'(pop && !empty) <= int'(Depth))
  else $error("dh_mshr_queue: overflow");

  a_count_step :
  assert property (@(posedge clk) disable iff (!check_q) 1'b1 |=> int'(count) == int'($past(
      count
  )) + $countones(
      $past(push)
  ) - int'($past(
      pop && !empty
  )))
  else $error("dh_mshr_queue: count step");

endmodule

bind dh_mshr_queue dh_mshr_queue_chk #(
    .Depth  (Depth),
    .NumPush(NumPush)
) u_queue_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
