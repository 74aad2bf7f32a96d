// -----------------------------------------------------------------------------
// dh_h2drx_chk.sv : assertions for dh_h2drx
// -----------------------------------------------------------------------------
module dh_h2drx_chk
  import dh_pkg::*;
  import dh_mshr_pkg::*;
#(
    parameter int unsigned NumTrackers = DefaultTrackers
) (
    // Each property looks at a few fields of the buses it watches
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        clk,
    input logic        rst_n,
    input logic        h2d_rsp_valid,
    input logic        h2d_rsp_credit_return,
    input logic        h2d_data_valid,
    input logic        h2d_data_credit_return,
    input trk_status_t mshr_h2drx_status     [NumTrackers],
    input evict_status_t evict_h2drx_status  [NumEvictEntries],
    input trk_go_t     h2drx_mshr_go,
    input trk_data_t   h2drx_mshr_data,
    input evict_rsp_t  h2drx_evict_rsp,
    input logic        rsp_err_valid,
    input logic        data_err_valid,
    input logic        proto_valid
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int unsigned RowWidth = unsigned'($clog2(NumTrackers));

  // ===========================================================================
  // Host credits
  // ===========================================================================
  // The host may hold at most the buffer depth; a message without a credit
  // would be lost.
  int rsp_credits;
  int data_credits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credits  <= 0;
      data_credits <= 0;
    end else begin
      rsp_credits  <= rsp_credits + int'(h2d_rsp_credit_return) - int'(h2d_rsp_valid);
      data_credits <= data_credits + int'(h2d_data_credit_return) - int'(h2d_data_valid);
    end
  end

  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!check_q) h2d_rsp_valid |-> rsp_credits > 0)
  else $error("dh_h2drx: H2D Rsp without a credit");

  a_data_credit :
  assert property (@(posedge clk) disable iff (!check_q) h2d_data_valid |-> data_credits > 0)
  else $error("dh_h2drx: H2D Data without a credit");

  a_rsp_credit_cap :
  assert property (@(posedge clk) disable iff (!check_q) rsp_credits <= int'(H2dRspCredits))
  else $error("dh_h2drx: H2D Rsp credits past buffer depth");

  a_data_credit_cap :
  assert property (@(posedge clk) disable iff (!check_q) data_credits <= int'(H2dDataCredits))
  else $error("dh_h2drx: H2D Data credits past buffer depth");

  // ===========================================================================
  // Deliveries
  // ===========================================================================
  logic      go_live;
  logic      go_seen;
  trk_kind_e go_kind;
  logic      data_live;
  logic      data_seen;
  trk_kind_e data_kind;

  assign go_live   = mshr_h2drx_status[h2drx_mshr_go.trk[RowWidth-1:0]].live;
  assign go_seen   = mshr_h2drx_status[h2drx_mshr_go.trk[RowWidth-1:0]].go_seen;
  assign go_kind   = mshr_h2drx_status[h2drx_mshr_go.trk[RowWidth-1:0]].kind;
  assign data_live = mshr_h2drx_status[h2drx_mshr_data.trk[RowWidth-1:0]].live;
  assign data_seen = mshr_h2drx_status[h2drx_mshr_data.trk[RowWidth-1:0]].data_seen;
  assign data_kind = mshr_h2drx_status[h2drx_mshr_data.trk[RowWidth-1:0]].kind;

  a_go_live :
  assert property (@(posedge clk) disable iff (!check_q)
                   h2drx_mshr_go.valid |-> go_live && !go_seen &&
                                           int'(h2drx_mshr_go.trk) < int'(NumTrackers))
  else $error("dh_h2drx: GO delivered to an idle or answered tracker");

  a_go_allowed :
  assert property (@(posedge clk) disable iff (!check_q) h2drx_mshr_go.valid |-> go_allowed(
      go_kind, h2drx_mshr_go.state
  ))
  else $error("dh_h2drx: GO state delivered that the request does not allow");

  a_data_live :
  assert property (@(posedge clk) disable iff (!check_q)
                   h2drx_mshr_data.valid |-> data_live && !data_seen &&
                                             trk_expects_data(
      data_kind
  ))
  else $error("dh_h2drx: data delivered to an idle or answered tracker");

  a_evict_go_state :
  assert property (@(posedge clk) disable iff (!check_q)
                   h2drx_evict_rsp.valid && !h2drx_evict_rsp.to_tracker &&
                   h2drx_evict_rsp.opcode != H2dWritePull |->
                   h2drx_evict_rsp.state inside {GoI, GoErr})
  else $error("dh_h2drx: GO state other than I or Err delivered to an eviction entry");

  a_evict_pull_once :
  assert property (@(posedge clk) disable iff (!check_q)
                   h2drx_evict_rsp.valid && !h2drx_evict_rsp.to_tracker &&
                   h2drx_evict_rsp.opcode != H2dGo |->
                   !evict_h2drx_status[h2drx_evict_rsp.evict].pulled)
  else $error("dh_h2drx: second pull delivered to an eviction entry");

  a_evict_pull_ended :
  assert property (@(posedge clk) disable iff (!check_q)
                   h2drx_evict_rsp.valid && !h2drx_evict_rsp.to_tracker &&
                   h2drx_evict_rsp.opcode != H2dGo |->
                   !evict_h2drx_status[h2drx_evict_rsp.evict].go_seen ||
                   (evict_h2drx_status[h2drx_evict_rsp.evict].dirty &&
                    !evict_h2drx_status[h2drx_evict_rsp.evict].go_err))
  else $error("dh_h2drx: pull delivered to an eviction entry after its GO-Err or its clean GO");

  a_pull_once :
  assert property (@(posedge clk) disable iff (!check_q)
                   h2drx_evict_rsp.valid && h2drx_evict_rsp.to_tracker |->
                   !mshr_h2drx_status[h2drx_evict_rsp.trk[RowWidth-1:0]].pulled)
  else $error("dh_h2drx: second pull delivered to a tracker");

  a_pull_go_err :
  assert property (@(posedge clk) disable iff (!check_q)
                   h2drx_evict_rsp.valid && h2drx_evict_rsp.to_tracker |->
                   !mshr_h2drx_status[h2drx_evict_rsp.trk[RowWidth-1:0]].go_err)
  else $error("dh_h2drx: pull delivered to a tracker after its GO-Err");

  a_pull_write :
  assert property (@(posedge clk) disable iff (!check_q)
                   h2drx_evict_rsp.valid && h2drx_evict_rsp.to_tracker |->
                   trk_is_write(
      mshr_h2drx_status[h2drx_evict_rsp.trk[RowWidth-1:0]].kind
  ))
  else $error("dh_h2drx: pull delivered for a tracker that is not a write");

  // ===========================================================================
  // Protocol error count
  // ===========================================================================
  // An idle report output means the backlog was empty a cycle earlier, so by
  // then every error detected up to the cycle before must have gone out once.
  longint err_in;
  longint err_in_lag;
  longint err_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_in     <= 0;
      err_in_lag <= 0;
      err_out    <= 0;
    end else begin
      err_in     <= err_in + longint'(rsp_err_valid) + longint'(data_err_valid);
      err_in_lag <= err_in;
      err_out    <= err_out + longint'(proto_valid);
    end
  end

  a_proto_drained :
  assert property (@(posedge clk) disable iff (!check_q) !proto_valid |-> err_out == err_in_lag)
  else $error("dh_h2drx: %0d protocol errors detected, %0d reported", err_in_lag, err_out);

  a_proto_no_extra :
  assert property (@(posedge clk) disable iff (!check_q) err_out + longint'(proto_valid) <= err_in)
  else $error("dh_h2drx: more protocol errors reported than detected");

endmodule

bind dh_h2drx dh_h2drx_chk #(
    .NumTrackers(NumTrackers)
) u_h2drx_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .h2d_rsp_valid         (h2d_rsp_valid),
    .h2d_rsp_credit_return (h2d_rsp_credit_return),
    .h2d_data_valid        (h2d_data_valid),
    .h2d_data_credit_return(h2d_data_credit_return),
    .mshr_h2drx_status     (mshr_h2drx_status),
    .evict_h2drx_status    (evict_h2drx_status),
    .h2drx_mshr_go         (h2drx_mshr_go),
    .h2drx_mshr_data       (h2drx_mshr_data),
    .h2drx_evict_rsp       (h2drx_evict_rsp),
    .rsp_err_valid         (rsp_err.valid),
    .data_err_valid        (data_err.valid),
    .proto_valid           (h2drx_csr_proto.valid)
);
