// -----------------------------------------------------------------------------
// dh_evict_table.sv : write-back entries and their host handshake
// -----------------------------------------------------------------------------
module dh_evict_table
  import dh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // pipeline
    input evict_alloc_t tag_evict_alloc_t3[NumBanks],
    input evict_snoop_t tag_evict_snoop_t3[NumBanks],
    input evict_line_t  data_evict_line_d4[NumBanks],
    input outcome_t     tag_outcome_t3    [NumBanks],

    // D2H Req
    output logic     evict_d2h_req_valid,
    output d2h_req_t evict_d2h_req,
    input  logic     d2h_evict_req_ready,

    // host responses
    // Entries ignore the tracker field.
    /* verilator lint_off UNUSEDSIGNAL */
    input  evict_rsp_t    h2drx_evict_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output evict_status_t evict_h2drx_status[NumEvictEntries],

    // entry view for the search and the offers
    output logic       entry_live    [NumEvictEntries],
    output line_addr_t entry_addr    [NumEvictEntries],
    output logic       entry_go_seen [NumEvictEntries],
    output mesi_e      entry_state   [NumEvictEntries],
    output logic       entry_fwd_done[NumEvictEntries],
    output part_idx_t  entry_part    [NumEvictEntries],

    // D2H Data requests and grants
    output logic       entry_fwd_req [NumEvictEntries],
    output host_id_t   entry_fwd_uqid[NumEvictEntries],
    output logic       entry_wb_req  [NumEvictEntries],
    output host_id_t   entry_wb_uqid [NumEvictEntries],
    output logic       entry_stale   [NumEvictEntries],
    output logic [BankWidth-1:0] entry_bank     [NumEvictEntries],
    output snoop_idx_t           entry_fwd_snoop[NumEvictEntries],
    output logic                 snoop_fwd_t3   [       NumBanks],
    input  logic       dout_fwd_grant,
    input  evict_idx_t dout_fwd_idx,
    input  logic       dout_wb_grant,
    input  evict_idx_t dout_wb_idx,

    // release and drop
    output evict_release_t table_release_now,
    output logic           table_go_now,
    output evict_idx_t     table_go_idx,
    output logic           table_drop_now
);

  typedef logic [NumEvictEntries-1:0] entry_vec_t;

  // ===========================================================================
  // Entry state
  // ===========================================================================
  logic         live_q        [NumEvictEntries];
  line_addr_t   addr_q        [NumEvictEntries];
  logic         dirty_q       [NumEvictEntries];
  mesi_e        state_q       [NumEvictEntries];
  part_idx_t    part_q        [NumEvictEntries];
  logic         line_valid_q  [NumEvictEntries];
  logic         req_sent_q    [NumEvictEntries];
  logic         go_seen_q     [NumEvictEntries];
  logic         go_err_q      [NumEvictEntries];
  logic         pulled_q      [NumEvictEntries];
  host_id_t     pull_uqid_q   [NumEvictEntries];
  logic         wb_sent_q     [NumEvictEntries];
  logic         fwd_wait_q    [NumEvictEntries];
  host_id_t     fwd_uqid_q    [NumEvictEntries];
  logic         fwd_done_q    [NumEvictEntries];
  logic         stale_q       [NumEvictEntries];
  logic [BankWidth-1:0] bank_q[NumEvictEntries];
  snoop_idx_t   fwd_snoop_q   [NumEvictEntries];

  // ===========================================================================
  // Events per entry
  // ===========================================================================
  entry_vec_t   alloc_now;
  entry_vec_t   line_now;
  logic [BankWidth-1:0] line_bank[NumEvictEntries];
  entry_vec_t   snoop_now;
  entry_vec_t   snoop_fwd_now;
  entry_vec_t   snoop_inv_now;
  entry_vec_t   snoop_shared_now;
  host_id_t     snoop_uqid    [NumEvictEntries];
  evict_alloc_t alloc_in      [NumEvictEntries];

  always_comb begin
    alloc_now     = '0;
    line_now      = '0;
    snoop_now        = '0;
    snoop_fwd_now    = '0;
    snoop_inv_now    = '0;
    snoop_shared_now = '0;
    for (int unsigned e = 0; e < NumEvictEntries; e++) begin
      alloc_in[e]   = '0;
      line_bank[e]  = '0;
      snoop_uqid[e] = '0;
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (tag_evict_alloc_t3[b].valid) begin
        alloc_now[tag_evict_alloc_t3[b].evict] = 1'b1;
        alloc_in[tag_evict_alloc_t3[b].evict]  = tag_evict_alloc_t3[b];
      end
      if (data_evict_line_d4[b].valid && data_evict_line_d4[b].kind == EvictLineVictim) begin
        line_now[data_evict_line_d4[b].evict] = 1'b1;
        line_bank[data_evict_line_d4[b].evict] = BankWidth'(b);
      end
      if (tag_evict_snoop_t3[b].valid) begin
        snoop_now[tag_evict_snoop_t3[b].evict]        = 1'b1;
        snoop_fwd_now[tag_evict_snoop_t3[b].evict]    = tag_evict_snoop_t3[b].fwd;
        snoop_inv_now[tag_evict_snoop_t3[b].evict]    = tag_evict_snoop_t3[b].invalidate;
        snoop_shared_now[tag_evict_snoop_t3[b].evict] = tag_evict_snoop_t3[b].shared;
        snoop_uqid[tag_evict_snoop_t3[b].evict]       = tag_evict_snoop_t3[b].uqid;
      end
    end
  end

  // Forwarding snoops arrive with the outcome that names their queue index
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      snoop_fwd_t3[b] = tag_evict_snoop_t3[b].valid && tag_evict_snoop_t3[b].fwd;
    end
  end

  // host response for an entry
  logic rsp_entry;
  logic rsp_go;
  logic rsp_err;
  logic rsp_pull;

  assign rsp_entry = h2drx_evict_rsp.valid && !h2drx_evict_rsp.to_tracker;
  assign rsp_err = h2drx_evict_rsp.state == GoErr;
  assign rsp_go = rsp_entry && h2drx_evict_rsp.opcode inside {H2dGo, H2dGoWritePull};
  assign rsp_pull  = rsp_entry && (h2drx_evict_rsp.opcode == H2dWritePull ||
                                   (h2drx_evict_rsp.opcode == H2dGoWritePull && !rsp_err));

  // ===========================================================================
  // D2H Req
  // ===========================================================================
  entry_vec_t req_pending;
  logic       req_valid_q;
  d2h_req_t   req_q;
  logic       req_load;
  logic       req_pick_valid;
  evict_idx_t req_pick_idx;
  evict_idx_t req_last_q;

  always_comb begin
    for (int unsigned e = 0; e < NumEvictEntries; e++) begin
      req_pending[e] = live_q[e] && !req_sent_q[e];
    end
  end

  // round robin from the entry after the last one sent
  dh_evict_pick #(
      .Width(NumEvictEntries)
  ) u_req_pick (
      .request(req_pending),
      .last   (req_last_q),
      .valid  (req_pick_valid),
      .index  (req_pick_idx)
  );

  assign req_load = req_pick_valid && (!req_valid_q || d2h_evict_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_last_q  <= '0;
    end else begin
      if (req_load) begin
        req_valid_q <= 1'b1;
        req_last_q  <= req_pick_idx;
      end else if (d2h_evict_req_ready) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_q.opcode <= dirty_q[req_pick_idx] ? D2hDirtyEvict : D2hCleanEvict;
      req_q.cqid   <= {CqidEvict, (CqidWidth - 1 - EvictIdxWidth)'(0), req_pick_idx};
      req_q.addr   <= addr_q[req_pick_idx];
    end
  end

  assign evict_d2h_req_valid = req_valid_q;
  assign evict_d2h_req       = req_q;

  // ===========================================================================
  // Completion and release
  // ===========================================================================
  // An entry is done when its GO and any pull are finished, its snoop forward
  // has left and its victim line has arrived, so no late write can land in a
  // reused entry. A snoop that found the entry before its GO reaches the
  // table only at T3, after that GO may have landed, so an entry named by a
  // snoop record waits one more cycle for the forward mark.
  entry_vec_t done_vec;
  logic       release_valid;
  evict_idx_t release_idx;
  logic       entry_release_now[NumEvictEntries];

  always_comb begin
    for (int unsigned e = 0; e < NumEvictEntries; e++) begin
      logic pull_finished;
      pull_finished = go_err_q[e] || (pulled_q[e] ? wb_sent_q[e] : !dirty_q[e]);
      done_vec[e] = live_q[e] && go_seen_q[e] && line_valid_q[e] && !fwd_wait_q[e] && pull_finished &&
                    !snoop_now[e];
    end
  end

  // lowest done entry first
  dh_evict_pick #(
      .Width(NumEvictEntries)
  ) u_release_pick (
      .request(done_vec),
      .last   ('1),
      .valid  (release_valid),
      .index  (release_idx)
  );

  always_comb begin
    for (int unsigned e = 0; e < NumEvictEntries; e++) begin
      entry_release_now[e] = release_valid && release_idx == evict_idx_t'(e);
    end
  end

  assign table_release_now.valid = release_valid;
  assign table_release_now.evict = release_idx;

  // A DirtyEvict line whose data has not left is lost on GO-Err.
  logic       rsp_wb_granted;
  evict_idx_t rsp_idx;

  assign rsp_idx = h2drx_evict_rsp.evict;
  assign table_go_now = rsp_go;
  assign table_go_idx = rsp_idx;
  assign rsp_wb_granted = dout_wb_grant && dout_wb_idx == rsp_idx;
  assign table_drop_now = rsp_go && rsp_err && live_q[rsp_idx] && dirty_q[rsp_idx] &&
                          !wb_sent_q[rsp_idx] && !rsp_wb_granted;

  // ===========================================================================
  // Entry update
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < NumEvictEntries; e++) begin
        live_q[e]       <= 1'b0;
        line_valid_q[e] <= 1'b0;
        req_sent_q[e]   <= 1'b0;
        go_seen_q[e]    <= 1'b0;
        go_err_q[e]     <= 1'b0;
        pulled_q[e]     <= 1'b0;
        wb_sent_q[e]    <= 1'b0;
        fwd_wait_q[e]   <= 1'b0;
        fwd_done_q[e]   <= 1'b0;
        stale_q[e]      <= 1'b0;
        state_q[e]      <= MesiI;
        dirty_q[e]      <= 1'b0;
      end
    end else begin
      for (int unsigned e = 0; e < NumEvictEntries; e++) begin
        if (alloc_now[e]) begin
          live_q[e]       <= 1'b1;
          line_valid_q[e] <= 1'b0;
          req_sent_q[e]   <= 1'b0;
          go_seen_q[e]    <= 1'b0;
          go_err_q[e]     <= 1'b0;
          pulled_q[e]     <= 1'b0;
          wb_sent_q[e]    <= 1'b0;
          fwd_wait_q[e]   <= 1'b0;
          fwd_done_q[e]   <= 1'b0;
          stale_q[e]      <= 1'b0;
          state_q[e]      <= alloc_in[e].state;
          dirty_q[e]      <= alloc_in[e].state == MesiM;
        end else begin
          if (entry_release_now[e]) begin
            live_q[e] <= 1'b0;
          end
          if (line_now[e]) begin
            line_valid_q[e] <= 1'b1;
          end
          if (req_load && req_pick_idx == evict_idx_t'(e)) begin
            req_sent_q[e] <= 1'b1;
          end
          if (rsp_go && rsp_idx == evict_idx_t'(e)) begin
            go_seen_q[e] <= 1'b1;
            go_err_q[e]  <= rsp_err;
          end
          if (rsp_pull && rsp_idx == evict_idx_t'(e)) begin
            pulled_q[e] <= 1'b1;
          end
          if (dout_wb_grant && dout_wb_idx == evict_idx_t'(e)) begin
            wb_sent_q[e] <= 1'b1;
          end

          // snoop before GO: forward once, and mark the pull data stale
          if (dout_fwd_grant && dout_fwd_idx == evict_idx_t'(e)) begin
            fwd_wait_q[e] <= 1'b0;
          end
          if (snoop_now[e]) begin
            if (snoop_fwd_now[e]) begin
              fwd_wait_q[e] <= 1'b1;
              fwd_done_q[e] <= 1'b1;
            end
            if (snoop_fwd_now[e] || snoop_inv_now[e]) begin
              stale_q[e] <= 1'b1;
            end
            if (snoop_inv_now[e]) begin
              state_q[e] <= MesiI;
            end else if (snoop_fwd_now[e] || snoop_shared_now[e]) begin
              state_q[e] <= MesiS;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < NumEvictEntries; e++) begin
      if (alloc_now[e]) begin
        addr_q[e] <= alloc_in[e].addr;
        part_q[e] <= alloc_in[e].part;
      end
      if (rsp_pull && rsp_idx == evict_idx_t'(e)) begin
        pull_uqid_q[e] <= h2drx_evict_rsp.uqid;
      end
      if (snoop_fwd_now[e]) begin
        fwd_uqid_q[e] <= snoop_uqid[e];
      end
      if (line_now[e]) begin
        bank_q[e] <= line_bank[e];
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (snoop_fwd_t3[b] && tag_evict_snoop_t3[b].evict == evict_idx_t'(e)) begin
          fwd_snoop_q[e] <= tag_outcome_t3[b].snp_idx;
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    for (int unsigned e = 0; e < NumEvictEntries; e++) begin
      entry_live[e] = live_q[e];
      entry_addr[e] = addr_q[e];
      entry_go_seen[e] = go_seen_q[e];
      entry_state[e] = state_q[e];
      entry_fwd_done[e] = fwd_done_q[e];
      entry_part[e] = part_q[e];
      entry_fwd_req[e] = fwd_wait_q[e] && line_valid_q[e];
      entry_fwd_uqid[e] = fwd_uqid_q[e];
      entry_wb_req[e]   = live_q[e] && pulled_q[e] && !wb_sent_q[e] && !go_err_q[e] &&
                          line_valid_q[e];
      entry_wb_uqid[e] = pull_uqid_q[e];
      entry_stale[e] = stale_q[e] || (snoop_now[e] && (snoop_fwd_now[e] || snoop_inv_now[e]));
      entry_bank[e] = bank_q[e];
      entry_fwd_snoop[e] = fwd_snoop_q[e];

      evict_h2drx_status[e].live = live_q[e];
      evict_h2drx_status[e].go_seen = go_seen_q[e];
      evict_h2drx_status[e].go_err = go_err_q[e];
      evict_h2drx_status[e].pulled = pulled_q[e];
      evict_h2drx_status[e].dirty = dirty_q[e];
    end
  end

endmodule
