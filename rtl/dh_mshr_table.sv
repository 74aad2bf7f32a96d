// -----------------------------------------------------------------------------
// dh_mshr_table.sv : tracker state, GO and data pairing
// -----------------------------------------------------------------------------
module dh_mshr_table
  import dh_pkg::*;
  import dh_mshr_pkg::*;
#(
    parameter int unsigned NumTrackers = DefaultTrackers
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  trk_alloc_t                       tag_mshr_alloc_t2     [   NumBanks],
    input  trk_go_t                          h2drx_mshr_go,
    input  trk_data_t                        h2drx_mshr_data,
    input  pull_done_t                       evict_mshr_pull_done,
    input  outcome_t                         tag_outcome_t3        [   NumBanks],
    input  trk_f2_result_t                   fill_table_f2,
    output trk_entry_t                       table_entry           [NumTrackers],
    output logic           [NumTrackers-1:0] table_addr_live,
    output logic           [NumTrackers-1:0] table_go_seen,
    output go_state_e                        table_go_state        [NumTrackers],
    output trk_done_t                        table_done            [          3],
    output trk_free_t                        table_replay_free     [   NumBanks],
    output trk_status_t                      mshr_h2drx_status     [NumTrackers],
    output logic           [NumTrackers-1:0] mshr_csr_trk_live,
    output pull_done_t                       mshr_evict_pull_cancel
);

  localparam int unsigned NumDone = 3;
  localparam int unsigned RowWidth = unsigned'($clog2(NumTrackers));

  trk_entry_t entry_q[NumTrackers];
  trk_state_e state_q[NumTrackers];
  logic [NumTrackers-1:0] addr_live_q;
  logic [NumTrackers-1:0] go_seen_q;
  go_state_e go_state_q[NumTrackers];
  logic [NumTrackers-1:0] data_seen_q;
  logic [NumTrackers-1:0] pull_done_q;

  function automatic logic [MaxTrackers-1:0] index_mask();
    logic [MaxTrackers-1:0] mask;
    mask = '0;
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      mask[t] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [MaxTrackers-1:0] IndexValid = index_mask();

  // Indices past the tracker count never reach the table
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowWidth-1:0] row(trk_idx_t trk);
    return trk[RowWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic in_range(trk_idx_t trk);
    return IndexValid[trk];
  endfunction

  function automatic logic names(logic valid, trk_idx_t trk, trk_idx_t index);
    return valid && trk == index;
  endfunction

  // ===========================================================================
  // Completion candidates
  // ===========================================================================
  // GO, data and pull-done each name one tracker per cycle. A tracker named by
  // two of them completes through the first one only.
  trk_idx_t done_trk[NumDone];
  logic [NumDone-1:0] done_event;

  assign done_trk[0]   = h2drx_mshr_go.trk;
  assign done_trk[1]   = h2drx_mshr_data.trk;
  assign done_trk[2]   = evict_mshr_pull_done.trk;
  assign done_event[0] = h2drx_mshr_go.valid;
  assign done_event[1] = h2drx_mshr_data.valid;
  assign done_event[2] = evict_mshr_pull_done.valid;

  always_comb begin
    for (int unsigned k = 0; k < NumDone; k++) begin
      trk_idx_t  trk;
      trk_kind_e kind;
      logic      go_seen;
      go_state_e go_state;
      logic      data_seen;
      logic      pull_done;
      logic      earlier;

      trk = done_trk[k];
      kind = entry_q[row(trk)].kind;
      go_seen = go_seen_q[row(trk)] || names(h2drx_mshr_go.valid, h2drx_mshr_go.trk, trk);
      go_state = names(h2drx_mshr_go.valid, h2drx_mshr_go.trk, trk) ? h2drx_mshr_go.state :
          go_state_q[row(trk)];
      data_seen = data_seen_q[row(trk)] || names(h2drx_mshr_data.valid, h2drx_mshr_data.trk, trk);
      pull_done = pull_done_q[row(trk)] ||
          (names(evict_mshr_pull_done.valid, evict_mshr_pull_done.trk, trk) && trk_is_write(kind));
      earlier = 1'b0;
      for (int unsigned j = 0; j < k; j++) begin
        earlier = earlier || (done_event[j] && done_trk[j] == trk);
      end

      table_done[k].valid = done_event[k] && !earlier && in_range(trk) && state_q[row(trk)] ==
          TrkWait && trk_complete(kind, go_seen, go_state, data_seen, pull_done);
      table_done[k].trk = trk;
      table_done[k].fill = trk_fills_ram(kind) && go_is_cacheable(go_state);
      table_done[k].group = entry_q[row(trk)].way[WayWidth-1];
      table_done[k].bank = entry_q[row(trk)].addr[BankWidth-1:0];
      table_done[k].early_credit = trk_fills_ram(kind) && go_is_cacheable(go_state) &&
          fill_credit_early(entry_q[row(trk)].primary_kind);
      table_done[k].part = entry_q[row(trk)].part;
    end
  end

  // ===========================================================================
  // Replayed primaries
  // ===========================================================================
  // The replay is known by its tracker, port, slot and line, because a port
  // keeps the slot of a woken primary until the replay is done.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      trk_idx_t trk;
      trk = tag_outcome_t3[b].trk;
      table_replay_free[b].valid     = tag_outcome_t3[b].valid &&
                                       tag_outcome_t3[b].src == SrcPort &&
                                       tag_outcome_t3[b].outcome inside {OutDone, OutError} &&
                                       in_range(trk) && state_q[row(trk)] == TrkReplay &&
          entry_q[row(trk)].port == tag_outcome_t3[b].port && entry_q[row(trk)].slot ==
          tag_outcome_t3[b].slot && entry_q[row(trk)].addr == tag_outcome_t3[b].addr;
      table_replay_free[b].trk = trk;
      table_replay_free[b].addr = entry_q[row(trk)].addr;
      table_replay_free[b].broadcast = 1'b1;
      table_replay_free[b].credit = op_takes_credit(entry_q[row(trk)].primary_kind);
      table_replay_free[b].part = entry_q[row(trk)].part;
    end
  end

  // ===========================================================================
  // Tracker state
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        state_q[t]    <= TrkIdle;
        go_state_q[t] <= GoI;
      end
      addr_live_q <= '0;
      go_seen_q   <= '0;
      data_seen_q <= '0;
      pull_done_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        logic alloc_hit;
        logic done_hit;
        logic free_hit;
        alloc_hit = 1'b0;
        for (int unsigned b = 0; b < NumBanks; b++) begin
          alloc_hit = alloc_hit ||
              names(tag_mshr_alloc_t2[b].valid, tag_mshr_alloc_t2[b].trk, TrkIdxWidth'(t));
        end
        done_hit = 1'b0;
        for (int unsigned k = 0; k < NumDone; k++) begin
          done_hit = done_hit || names(table_done[k].valid, table_done[k].trk, TrkIdxWidth'(t));
        end
        free_hit =
            names(fill_table_f2.valid && fill_table_f2.free, fill_table_f2.trk, TrkIdxWidth'(t));
        for (int unsigned b = 0; b < NumBanks; b++) begin
          free_hit = free_hit ||
              names(table_replay_free[b].valid, table_replay_free[b].trk, TrkIdxWidth'(t));
        end

        if (alloc_hit) begin
          state_q[t]     <= TrkWait;
          go_seen_q[t]   <= 1'b0;
          go_state_q[t]  <= GoI;
          data_seen_q[t] <= 1'b0;
          pull_done_q[t] <= 1'b0;
        end else begin
          if (names(h2drx_mshr_go.valid, h2drx_mshr_go.trk, TrkIdxWidth'(t))) begin
            go_seen_q[t]  <= 1'b1;
            go_state_q[t] <= h2drx_mshr_go.state;
          end
          if (names(h2drx_mshr_data.valid, h2drx_mshr_data.trk, TrkIdxWidth'(t))) begin
            data_seen_q[t] <= 1'b1;
          end
          if (names(
                  evict_mshr_pull_done.valid, evict_mshr_pull_done.trk, TrkIdxWidth'(t)
              ) && state_q[t] == TrkWait && trk_is_write(
                  entry_q[t].kind
              )) begin
            pull_done_q[t] <= 1'b1;
          end
          if (done_hit) begin
            state_q[t] <= TrkQueued;
          end
          if (names(
                  fill_table_f2.valid && fill_table_f2.replay, fill_table_f2.trk, TrkIdxWidth'(t)
              )) begin
            state_q[t] <= TrkReplay;
          end
          if (free_hit) begin
            state_q[t] <= TrkIdle;
          end
        end

        if (alloc_hit) begin
          addr_live_q[t] <= 1'b1;
          for (int unsigned b = 0; b < NumBanks; b++) begin
            if (names(tag_mshr_alloc_t2[b].valid, tag_mshr_alloc_t2[b].trk, TrkIdxWidth'(t))) begin
              addr_live_q[t] <= tag_mshr_alloc_t2[b].kind != TrkCacheFlush;
            end
          end
        end else if (free_hit) begin
          addr_live_q[t] <= 1'b0;
        end
      end
    end
  end

  // Fields written at allocation only
  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (tag_mshr_alloc_t2[b].valid) begin
        entry_q[row(
            tag_mshr_alloc_t2[b].trk
        )] <=
        '{
            kind: tag_mshr_alloc_t2[b].kind,
            addr: tag_mshr_alloc_t2[b].addr,
            way: tag_mshr_alloc_t2[b].way,
            cacheable: tag_mshr_alloc_t2[b].cacheable,
            upgrade: tag_mshr_alloc_t2[b].upgrade,
            primary_kind: tag_mshr_alloc_t2[b].primary_kind,
            port: tag_mshr_alloc_t2[b].port,
            slot: tag_mshr_alloc_t2[b].slot,
            part: tag_mshr_alloc_t2[b].part,
            pull: tag_mshr_alloc_t2[b].pull,
            pull_valid: tag_mshr_alloc_t2[b].pull_valid
        };
      end
    end
  end

  // ===========================================================================
  // Pull slot cancel on GO-Err
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_evict_pull_cancel <= '0;
    end else begin
      mshr_evict_pull_cancel.valid <= h2drx_mshr_go.valid && h2drx_mshr_go.state == GoErr &&
                                      trk_is_write(
          entry_q[row(h2drx_mshr_go.trk)].kind
      ) && entry_q[row(
          h2drx_mshr_go.trk
      )].pull_valid && !pull_done_q[row(
          h2drx_mshr_go.trk
      )];
      mshr_evict_pull_cancel.trk <= h2drx_mshr_go.trk;
    end
  end

  // ===========================================================================
  // Views
  // ===========================================================================
  always_comb begin
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      table_entry[t]                 = entry_q[t];
      table_go_state[t]              = go_state_q[t];
      mshr_h2drx_status[t].live      = state_q[t] != TrkIdle;
      mshr_h2drx_status[t].kind      = entry_q[t].kind;
      mshr_h2drx_status[t].go_seen   = go_seen_q[t];
      mshr_h2drx_status[t].data_seen = data_seen_q[t];
      mshr_csr_trk_live[t]           = state_q[t] != TrkIdle;
    end
  end

  assign table_addr_live = addr_live_q;
  assign table_go_seen   = go_seen_q;

endmodule
