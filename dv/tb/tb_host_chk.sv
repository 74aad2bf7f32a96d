// -----------------------------------------------------------------------------
// tb_host_chk.sv : host channel credit checks, bound to dh_top
// -----------------------------------------------------------------------------
// The checks sample the asynchronous reset at the clock, as the rules they
// check are stated per cycle.
/* verilator lint_off SYNCASYNCNET */
module tb_host_chk
  import dh_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      d2h_req_valid,
    input d2h_req_t  d2h_req,
    input logic      d2h_req_credit_return,
    input logic      d2h_rsp_valid,
    input d2h_rsp_t  d2h_rsp,
    input logic      d2h_rsp_credit_return,
    input logic      d2h_data_valid,
    input d2h_data_t d2h_data,
    input logic      d2h_data_credit_return,
    input logic      h2d_req_valid,
    input logic      h2d_req_credit_return,
    input logic      h2d_rsp_valid,
    input logic      h2d_rsp_credit_return,
    input logic      h2d_data_valid,
    input logic      h2d_data_credit_return
);

  // ===========================================================================
  // Start of D2H credit returns
  // ===========================================================================
  // After a reset the link may return D2H credits from the first cycle in which
  // the block returns any H2D credit. A D2H credit returned before that cycle,
  // or while rst_n is low, is lost to the block, so it is a host protocol error
  // and is not counted.
  logic h2d_credit_any;
  logic d2h_credit_any;
  logic credits_seen;
  logic credits_open;

  assign h2d_credit_any = h2d_req_credit_return | h2d_rsp_credit_return | h2d_data_credit_return;
  assign d2h_credit_any = d2h_req_credit_return | d2h_rsp_credit_return | d2h_data_credit_return;
  assign credits_open   = credits_seen | h2d_credit_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credits_seen <= 1'b0;
    else if (h2d_credit_any) credits_seen <= 1'b1;
  end

  // ===========================================================================
  // Credit counters
  // ===========================================================================
  localparam int unsigned CountWidth = 8;
  localparam logic [CountWidth-1:0] D2hCreditLimit = 8'd64;

  logic [CountWidth-1:0] d2h_req_credits;
  logic [CountWidth-1:0] d2h_rsp_credits;
  logic [CountWidth-1:0] d2h_data_credits;
  logic [CountWidth-1:0] h2d_req_credits;
  logic [CountWidth-1:0] h2d_rsp_credits;
  logic [CountWidth-1:0] h2d_data_credits;

  always_ff @(posedge clk) begin
    if (!rst_n || !credits_open) begin
      d2h_req_credits  <= '0;
      d2h_rsp_credits  <= '0;
      d2h_data_credits <= '0;
    end else begin
      d2h_req_credits  <= d2h_req_credits + CountWidth'(d2h_req_credit_return) - CountWidth'(d2h_req_valid);
      d2h_rsp_credits  <= d2h_rsp_credits + CountWidth'(d2h_rsp_credit_return) - CountWidth'(d2h_rsp_valid);
      d2h_data_credits <= d2h_data_credits + CountWidth'(d2h_data_credit_return) -
                          CountWidth'(d2h_data_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h2d_req_credits  <= '0;
      h2d_rsp_credits  <= '0;
      h2d_data_credits <= '0;
    end else begin
      h2d_req_credits  <= h2d_req_credits + CountWidth'(h2d_req_credit_return) - CountWidth'(h2d_req_valid);
      h2d_rsp_credits  <= h2d_rsp_credits + CountWidth'(h2d_rsp_credit_return) - CountWidth'(h2d_rsp_valid);
      h2d_data_credits <= h2d_data_credits + CountWidth'(h2d_data_credit_return) -
                          CountWidth'(h2d_data_valid);
    end
  end

  // ===========================================================================
  // Device to host: send only with a credit
  // ===========================================================================
  a_d2h_credit_early :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_credit_any |-> credits_open)
  else
    $error("host protocol error: D2H credit returned before the block's first H2D credit return");

  a_d2h_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_req_valid |-> d2h_req_credits != '0)
  else $error("D2H Req sent without a credit");

  a_d2h_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_rsp_valid |-> d2h_rsp_credits != '0)
  else $error("D2H Rsp sent without a credit");

  a_d2h_data_credit :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_data_valid |-> d2h_data_credits != '0)
  else $error("D2H Data sent without a credit");

  a_d2h_credit_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    d2h_req_credits <= D2hCreditLimit && d2h_rsp_credits <= D2hCreditLimit &&
    d2h_data_credits <= D2hCreditLimit)
  else $error("host returned more D2H credits than the block counts");

  a_d2h_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_req_valid |-> !$isunknown(d2h_req))
  else $error("D2H Req with unknown bits");

  a_d2h_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_rsp_valid |-> !$isunknown(d2h_rsp))
  else $error("D2H Rsp with unknown bits");

  a_d2h_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_data_valid |-> !$isunknown(d2h_data))
  else $error("D2H Data with unknown bits");

  // ===========================================================================
  // Host to device: the block returns at most its buffer depth
  // ===========================================================================
  a_h2d_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_req_valid |-> h2d_req_credits != '0)
  else $error("H2D Req sent without a credit");

  a_h2d_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_rsp_valid |-> h2d_rsp_credits != '0)
  else $error("H2D Rsp sent without a credit");

  a_h2d_data_credit :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_data_valid |-> h2d_data_credits != '0)
  else $error("H2D Data sent without a credit");

  a_h2d_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
    h2d_req_credits <= CountWidth'(SnoopQueueDepth) && h2d_rsp_credits <= CountWidth'(H2dRspCredits) &&
    h2d_data_credits <= CountWidth'(H2dDataCredits))
  else $error("block returned more H2D credits than its buffers hold");

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_d2h_credit_in_reset :
  assert property (@(posedge clk) !rst_n |-> !d2h_credit_any)
  else $error("host protocol error: D2H credit returned while rst_n is low");

  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !d2h_req_valid && !d2h_rsp_valid && !d2h_data_valid && !h2d_req_credit_return &&
               !h2d_rsp_credit_return && !h2d_data_credit_return)
  else $error("host channel active in reset");

endmodule
