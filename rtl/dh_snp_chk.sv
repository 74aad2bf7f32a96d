// -----------------------------------------------------------------------------
// dh_snp_chk.sv : snoop queue assertions
// -----------------------------------------------------------------------------
module dh_snp_chk
  import dh_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           h2d_req_valid,
    input logic                           h2d_req_credit_return,
    input pipe_op_t                       snp_arb_op           [NumBanks],
    input outcome_t                       tag_outcome_t3       [NumBanks],
    input logic                           d2h_rsp_valid,
    input logic                           d2h_rsp_credit_return,
    input logic                           evict_snp_data_done,
    input snoop_idx_t                     evict_snp_data_idx,
    input logic     [SnoopQueueDepth-1:0] free_vec,
    input logic     [SnoopQueueDepth-1:0] active_vec
);

  // ===========================================================================
  // Shadow credit counts
  // ===========================================================================
  localparam int QueueDepth = int'(SnoopQueueDepth);
  localparam int RspMax = 64;

  int   host_req_credits;
  int   rsp_credits;
  int   live_entries;
  logic check_on_q;

  // Assertions start one cycle after reset, so rst_n stays an asynchronous reset only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_req_credits <= 0;
      rsp_credits      <= 0;
      check_on_q       <= 1'b0;
    end else begin
      host_req_credits <= host_req_credits + int'(h2d_req_credit_return) - int'(h2d_req_valid);
      rsp_credits      <= rsp_credits + int'(d2h_rsp_credit_return) - int'(d2h_rsp_valid);
      check_on_q       <= 1'b1;
    end
  end

  assign live_entries = $countones(~free_vec);

  // ===========================================================================
  // Credits
  // ===========================================================================
  a_req_has_credit :
  assert property (@(posedge clk) disable iff (!check_on_q) h2d_req_valid |-> host_req_credits != 0)
  else $error("H2D Req without a credit");

  a_req_has_entry :
  assert property (@(posedge clk) disable iff (!check_on_q) h2d_req_valid |-> free_vec != '0)
  else $error("H2D Req with a full snoop queue");

  a_req_credit_bound :
  assert property (@(posedge clk) disable iff (!check_on_q)
    host_req_credits + live_entries <= QueueDepth)
  else $error("more H2D Req credits returned than entries");

  a_rsp_has_credit :
  assert property (@(posedge clk) disable iff (!check_on_q) d2h_rsp_valid |-> rsp_credits != 0)
  else $error("D2H Rsp sent without a credit");

  a_rsp_credit_max :
  assert property (@(posedge clk) disable iff (!check_on_q) rsp_credits <= RspMax)
  else $error("D2H Rsp credits above 64");

  // Forwarded data leaves before its entry is freed
  a_data_entry_live :
  assert property (@(posedge clk) disable iff (!check_on_q)
    evict_snp_data_done |-> !free_vec[evict_snp_data_idx])
  else $error("snoop data left for a free snoop queue entry");

  // ===========================================================================
  // Issue
  // ===========================================================================
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    a_present_bank :
    assert property (@(posedge clk) disable iff (!check_on_q)
      snp_arb_op[b].valid |-> int'(snp_arb_op[b].addr[BankWidth-1:0]) == b &&
                              snp_arb_op[b].src == SrcSnoop && snp_arb_op[b].kind == OpSnoop)
    else $error("snoop presented to the wrong bank");

    a_present_active :
    assert property (@(posedge clk) disable iff (!check_on_q)
      snp_arb_op[b].valid |-> active_vec[snp_arb_op[b].snp_idx])
    else $error("snoop presented from an idle entry");

    a_outcome_active :
    assert property (@(posedge clk) disable iff (!check_on_q)
      tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcSnoop |->
        active_vec[tag_outcome_t3[b].snp_idx])
    else $error("snoop outcome for an idle entry");

    for (genvar k = b + 1; k < NumBanks; k++) begin : g_pair
      a_present_distinct :
      assert property (@(posedge clk) disable iff (!check_on_q)
        snp_arb_op[b].valid && snp_arb_op[k].valid |->
          snp_arb_op[b].snp_idx != snp_arb_op[k].snp_idx)
      else $error("one snoop presented to two banks");
    end
  end

endmodule

bind dh_snp dh_snp_chk u_dh_snp_chk (.*);
