// -----------------------------------------------------------------------------
// dh_snp.sv : snoop queue, per-bank issue and snoop responses
// -----------------------------------------------------------------------------
module dh_snp
  import dh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // H2D Req
    input  logic     h2d_req_valid,
    input  h2d_req_t h2d_req,
    output logic     h2d_req_credit_return,

    // snoop slot of each bank
    output pipe_op_t snp_arb_op   [NumBanks],
    input  logic     arb_snp_ready[NumBanks],

    // outcomes, tracker releases and forwarded data sent
    input outcome_t     tag_outcome_t3[NumBanks],
    input trk_release_t mshr_rel_trk  [NumBanks],
    input logic         evict_snp_data_done,
    input snoop_idx_t   evict_snp_data_idx,

    // D2H Rsp
    output logic     d2h_rsp_valid,
    output d2h_rsp_t d2h_rsp,
    input  logic     d2h_rsp_credit_return
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================
  localparam int unsigned NumEntries = SnoopQueueDepth;
  localparam int unsigned ReturnWidth = SnoopIdxWidth + 1;
  localparam int unsigned RspCreditMax = 64;
  localparam int unsigned RspCreditWidth = $clog2(RspCreditMax + 1);

  typedef enum logic [2:0] {
    SnpFree     = 3'd0,
    SnpReady    = 3'd1,
    SnpIssued   = 3'd2,
    SnpParked   = 3'd3,
    SnpAnswered = 3'd4,
    SnpDataWait = 3'd5
  } snp_state_e;

  typedef logic [NumEntries-1:0] entry_vec_t;

  // ===========================================================================
  // Entry table
  // ===========================================================================
  snp_state_e      entry_state_q [NumEntries];
  snp_state_e      entry_state_d [NumEntries];
  line_addr_t      entry_addr_q  [NumEntries];
  host_id_t        entry_uqid_q  [NumEntries];
  h2d_snp_opcode_e entry_opcode_q[NumEntries];
  trk_idx_t        entry_trk_q   [NumEntries];
  trk_idx_t        entry_trk_d   [NumEntries];
  entry_vec_t      entry_wait_q  [NumEntries];
  entry_vec_t      entry_wait_d  [NumEntries];
  mesi_e           entry_prior_q [NumEntries];
  mesi_e           entry_prior_d [NumEntries];
  mesi_e           entry_final_q [NumEntries];
  mesi_e           entry_final_d [NumEntries];
  logic            entry_fwd_q   [NumEntries];
  logic            entry_fwd_d   [NumEntries];
  entry_vec_t      data_left_q;

  // entry_older_q[i][j]: entry i arrived before entry j
  entry_vec_t      entry_older_q [NumEntries];

  entry_vec_t      free_vec;
  entry_vec_t      active_vec;
  entry_vec_t      answered_vec;
  entry_vec_t      answered_now;
  entry_vec_t      same_line_vec;
  entry_vec_t      taken_now;
  entry_vec_t      data_done_now;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      free_vec[e]      = entry_state_q[e] == SnpFree;
      active_vec[e]    = entry_state_q[e] inside {SnpReady, SnpIssued, SnpParked};
      answered_vec[e]  = entry_state_q[e] == SnpAnswered;
      same_line_vec[e] = entry_addr_q[e] == h2d_req.addr;
    end
  end

  // ===========================================================================
  // Allocation
  // ===========================================================================
  logic       alloc_valid;
  snoop_idx_t alloc_idx;

  always_comb begin
    alloc_idx = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (free_vec[e]) begin
        alloc_idx = snoop_idx_t'(e);
      end
    end
  end

  assign alloc_valid = h2d_req_valid && (free_vec != '0);

  // ===========================================================================
  // Release matching
  // ===========================================================================
  function automatic logic trk_released(trk_idx_t trk, trk_release_t rel[NumBanks]);
    logic hit;
    hit = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      hit |= rel[b].valid && rel[b].trk == trk;
    end
    return hit;
  endfunction

  // ===========================================================================
  // Response pick
  // ===========================================================================
  logic       [RspCreditWidth-1:0] rsp_credit_q;
  logic                            rsp_send;
  entry_vec_t                      rsp_pick_vec;
  snoop_idx_t                      rsp_pick_idx;

  always_comb begin
    rsp_pick_vec = '0;
    rsp_pick_idx = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (answered_vec[e] && (answered_vec & entry_older_for(snoop_idx_t'(e))) == '0) begin
        rsp_pick_vec[e] = 1'b1;
        rsp_pick_idx    = snoop_idx_t'(e);
      end
    end
  end

  assign rsp_send = (answered_vec != '0) && (rsp_credit_q != '0);

  // Column e of the age matrix: the entries older than e
  function automatic entry_vec_t entry_older_for(snoop_idx_t e);
    entry_vec_t older;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      older[i] = entry_older_q[i][e];
    end
    return older;
  endfunction

  // ===========================================================================
  // Entry next state
  // ===========================================================================
  logic       present_valid_q[NumBanks];
  snoop_idx_t present_idx_q  [NumBanks];

  always_comb begin
    taken_now     = '0;
    answered_now  = '0;
    data_done_now = '0;
    if (evict_snp_data_done) begin
      data_done_now[evict_snp_data_idx] = 1'b1;
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (present_valid_q[b] && arb_snp_ready[b]) begin
        taken_now[present_idx_q[b]] = 1'b1;
      end
      if (tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcSnoop &&
          tag_outcome_t3[b].outcome == OutSnoopDone) begin
        answered_now[tag_outcome_t3[b].snp_idx] = 1'b1;
      end
    end
  end

  always_comb begin
    snoop_idx_t outcome_idx;
    outcome_idx = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      entry_state_d[e] = entry_state_q[e];
      entry_trk_d[e]   = entry_trk_q[e];
      entry_wait_d[e]  = entry_wait_q[e] & ~answered_now;
      entry_prior_d[e] = entry_prior_q[e];
      entry_final_d[e] = entry_final_q[e];
      entry_fwd_d[e]   = entry_fwd_q[e];

      // issue
      if (taken_now[e]) begin
        entry_state_d[e] = SnpIssued;
      end

      // parked snoop woken by its tracker release
      if (entry_state_q[e] == SnpParked && trk_released(entry_trk_q[e], mshr_rel_trk)) begin
        entry_state_d[e] = SnpReady;
      end

      // The entry and its H2D Req credit are held until forwarded data has
      // left on D2H Data, because the entry owns its snoop data entry.
      if (rsp_send && rsp_pick_vec[e]) begin
        entry_state_d[e] = (entry_fwd_q[e] && !data_left_q[e] && !data_done_now[e]) ?
                           SnpDataWait : SnpFree;
      end
      if (entry_state_q[e] == SnpDataWait && data_done_now[e]) begin
        entry_state_d[e] = SnpFree;
      end
    end

    // outcomes
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcSnoop) begin
        outcome_idx = tag_outcome_t3[b].snp_idx;
        if (tag_outcome_t3[b].outcome == OutSnoopDone) begin
          entry_state_d[outcome_idx] = SnpAnswered;
          entry_prior_d[outcome_idx] = tag_outcome_t3[b].prior_state;
          entry_final_d[outcome_idx] = tag_outcome_t3[b].final_state;
          entry_fwd_d[outcome_idx]   = tag_outcome_t3[b].fwd_data;
        end else if (tag_outcome_t3[b].outcome == OutParkTrk) begin
          entry_trk_d[outcome_idx] = tag_outcome_t3[b].trk;
          // A release in the cycle of the outcome is already past: re-issue now.
          if (trk_released(tag_outcome_t3[b].trk, mshr_rel_trk)) begin
            entry_state_d[outcome_idx] = SnpReady;
          end else begin
            entry_state_d[outcome_idx] = SnpParked;
          end
        end else begin
          entry_state_d[outcome_idx] = SnpReady;
        end
      end
    end

    // arrival
    if (alloc_valid) begin
      entry_state_d[alloc_idx] = SnpReady;
      entry_wait_d[alloc_idx]  = same_line_vec & active_vec & ~answered_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        entry_state_q[e] <= SnpFree;
        entry_wait_q[e]  <= '0;
        entry_older_q[e] <= '0;
      end
      data_left_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        entry_state_q[e] <= entry_state_d[e];
        entry_wait_q[e]  <= entry_wait_d[e];
      end
      data_left_q <= (data_left_q | data_done_now) & ~(alloc_valid ? entry_vec_t'(1) << alloc_idx : '0);

      // the new entry is younger than every other
      if (alloc_valid) begin
        for (int unsigned e = 0; e < NumEntries; e++) begin
          entry_older_q[e][alloc_idx] <= snoop_idx_t'(e) != alloc_idx;
        end
        entry_older_q[alloc_idx] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (entry_state_d[e] == SnpParked) begin
        entry_trk_q[e] <= entry_trk_d[e];
      end
      if (answered_now[e]) begin
        entry_prior_q[e] <= entry_prior_d[e];
        entry_final_q[e] <= entry_final_d[e];
        entry_fwd_q[e]   <= entry_fwd_d[e];
      end
    end
    if (alloc_valid) begin
      entry_addr_q[alloc_idx]   <= h2d_req.addr;
      entry_uqid_q[alloc_idx]   <= h2d_req.uqid;
      entry_opcode_q[alloc_idx] <= h2d_req.opcode;
    end
  end

  // ===========================================================================
  // Per-bank issue
  // ===========================================================================
  // The oldest snoop of each bank whose older same-line snoops are answered.
  // Entries taken this cycle are left out, so the registered choice is fresh.
  entry_vec_t issue_vec [NumBanks];
  logic       pick_valid[NumBanks];
  snoop_idx_t pick_idx  [NumBanks];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        issue_vec[b][e] = entry_state_q[e] == SnpReady && entry_wait_q[e] == '0 &&
                          !taken_now[e] && entry_addr_q[e][BankWidth-1:0] == b[BankWidth-1:0];
      end
    end

    for (int unsigned b = 0; b < NumBanks; b++) begin
      pick_valid[b] = issue_vec[b] != '0;
      pick_idx[b]   = '0;
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (issue_vec[b][e] && (issue_vec[b] & entry_older_for(snoop_idx_t'(e))) == '0) begin
          pick_idx[b] = snoop_idx_t'(e);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        present_valid_q[b] <= 1'b0;
        present_idx_q[b]   <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        present_valid_q[b] <= pick_valid[b];
        present_idx_q[b]   <= pick_idx[b];
      end
    end
  end

  pipe_op_t present_op_d[NumBanks];
  pipe_op_t present_op_q[NumBanks];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      present_op_d[b]            = '0;
      present_op_d[b].valid      = pick_valid[b];
      present_op_d[b].src        = SrcSnoop;
      present_op_d[b].kind       = OpSnoop;
      present_op_d[b].addr       = entry_addr_q[pick_idx[b]];
      present_op_d[b].groups     = '1;
      present_op_d[b].snp_opcode = entry_opcode_q[pick_idx[b]];
      present_op_d[b].uqid       = entry_uqid_q[pick_idx[b]];
      present_op_d[b].snp_idx    = pick_idx[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        present_op_q[b] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        present_op_q[b] <= present_op_d[b];
      end
    end
  end

  assign snp_arb_op = present_op_q;

  // ===========================================================================
  // D2H Rsp
  // ===========================================================================
  logic     rsp_valid_q;
  d2h_rsp_t rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credit_q <= '0;
      rsp_valid_q  <= 1'b0;
    end else begin
      rsp_credit_q <= rsp_credit_q + RspCreditWidth'(d2h_rsp_credit_return) -
                      RspCreditWidth'(rsp_send);
      rsp_valid_q <= rsp_send;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_send) begin
      rsp_q.uqid        <= entry_uqid_q[rsp_pick_idx];
      rsp_q.prior_state <= entry_prior_q[rsp_pick_idx];
      rsp_q.final_state <= entry_final_q[rsp_pick_idx];
      rsp_q.fwd_data    <= entry_fwd_q[rsp_pick_idx];
    end
  end

  assign d2h_rsp_valid = rsp_valid_q;
  assign d2h_rsp       = rsp_q;

  // ===========================================================================
  // H2D Req credits
  // ===========================================================================
  // All 16 credits are owed after reset; every freed entry owes one more.
  logic [ReturnWidth-1:0] credit_owed_q;
  logic                   credit_pulse;
  logic                   credit_return_q;
  logic [            1:0] free_count;

  assign credit_pulse = credit_owed_q != '0;

  logic rsp_free;
  logic data_free;

  assign rsp_free   = rsp_send && (!entry_fwd_q[rsp_pick_idx] || data_left_q[rsp_pick_idx] ||
                                   data_done_now[rsp_pick_idx]);
  assign data_free  = evict_snp_data_done && entry_state_q[evict_snp_data_idx] == SnpDataWait;
  assign free_count = 2'(rsp_free) + 2'(data_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_owed_q   <= ReturnWidth'(NumEntries);
      credit_return_q <= 1'b0;
    end else begin
      credit_owed_q   <= credit_owed_q - ReturnWidth'(credit_pulse) + ReturnWidth'(free_count);
      credit_return_q <= credit_pulse;
    end
  end

  assign h2d_req_credit_return = credit_return_q;

endmodule
