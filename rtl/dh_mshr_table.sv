// -----------------------------------------------------------------------------
// dh_mshr_table.sv : tracker state, GO and data pairing
// -----------------------------------------------------------------------------
module dh_mshr_table
  import dh_pkg::*;
  import dh_mshr_pkg::*;
#(
    parameter int unsigned NumTrackers = DefaultTrackers,
    parameter int unsigned NumPorts    = DefaultPorts
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  trk_alloc_t                       tag_mshr_alloc_t3     [   NumBanks],
    input  trk_go_t                          h2drx_mshr_go,
    input  trk_data_t                        h2drx_mshr_data,
    // Only the valid bit, target and tracker index are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  evict_rsp_t                       h2drx_evict_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pull_done_t                       evict_mshr_pull_done,
    input  outcome_t                         tag_outcome_t3        [   NumBanks],
    input  trk_lookup_t                      mshr_tag_lookup_t2    [   NumBanks],
    input  trk_member_t                      mshr_tag_member_t2    [   NumBanks],
    input  trk_f2_result_t                   fill_table_f2,
    input  trk_merge_t                       tag_mshr_merge_t3     [   NumBanks],
    input  merge_back_t                      port_mshr_back        [   NumPorts],
    output trk_entry_t                       table_entry           [NumTrackers],
    output logic           [NumTrackers-1:0] table_addr_live,
    output logic           [NumTrackers-1:0] table_go_seen,
    output go_state_e                        table_go_state        [NumTrackers],
    output trk_done_t                        table_done            [          3],
    output trk_free_t                        table_replay_free     [   NumBanks],
    output trk_status_t                      mshr_h2drx_status     [NumTrackers],
    output logic           [NumTrackers-1:0] mshr_csr_trk_live,
    output pull_done_t                       mshr_evict_pull_cancel,
    // merges
    output logic           [NumTrackers-1:0] table_merge_open,
    output logic           [NumTrackers-1:0] table_replay,
    output logic           [NumTrackers-1:0] table_woken,
    output logic           [NumTrackers-1:0] table_snoop,
    output logic           [   NumPorts-1:0] table_merged          [NumTrackers],
    output logic           [NumTrackers-1:0] table_has_merged,
    output logic           [NumTrackers-1:0] table_parked_fill,
    output logic           [NumTrackers-1:0] table_wake_pending,
    output logic           [NumTrackers-1:0] table_reserve,
    output logic           [NumTrackers-1:0] table_reserved,
    output logic           [NumTrackers-1:0] table_primary_back,
    output trk_settle_t                      table_settle          [NumSettle],
    output logic                             table_wake_pop,
    output merge_wake_entry_t                table_wake_head,
    output merge_wake_t                      mshr_port_merge_wake
);

  localparam int unsigned NumDone = 3;
  localparam int unsigned RowWidth = unsigned'($clog2(NumTrackers));
  localparam int unsigned WakePush = NumBanks + 2;
  localparam int unsigned WakeWidth = $bits(merge_wake_entry_t);

  typedef logic [NumPorts-1:0] port_vec_t;

  trk_entry_t entry_q[NumTrackers];
  trk_state_e state_q[NumTrackers];
  logic [NumTrackers-1:0] addr_live_q;
  logic [NumTrackers-1:0] go_seen_q;
  go_state_e go_state_q[NumTrackers];
  logic [NumTrackers-1:0] data_seen_q;
  logic [NumTrackers-1:0] pull_done_q;
  logic [NumTrackers-1:0] pulled_q;
  port_vec_t merged_q[NumTrackers];
  logic [NumTrackers-1:0] woken_q;
  logic [NumTrackers-1:0] served_q;
  logic [NumTrackers-1:0] snoop_q;
  logic [NumTrackers-1:0] hold_q;
  logic [NumTrackers-1:0] filled_q;
  logic [NumTrackers-1:0] reserve_q;
  logic [NumTrackers-1:0] clear_owed_q;
  logic [NumTrackers-1:0] primary_back_q;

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

  function automatic port_vec_t port_bit(port_idx_t port);
    return port_vec_t'(1) << port;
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
      table_done[k].group = entry_q[row(trk)].group;
      table_done[k].bank = entry_q[row(trk)].addr[BankWidth-1:0];
      table_done[k].early_credit = trk_fills_ram(kind) && go_is_cacheable(go_state) &&
          fill_credit_early(entry_q[row(trk)].primary_kind);
      table_done[k].part = entry_q[row(trk)].part;
    end
  end

  // ===========================================================================
  // Reads gone back to their ports
  // ===========================================================================
  // Every back of one cycle answers the same merge wake, so it names one tracker
  port_vec_t             back_ports;
  trk_idx_t              back_trk;
  logic [RowWidth-1:0]   back_row;
  logic                  back_primary;
  port_vec_t             back_members;

  always_comb begin
    back_trk = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      back_ports[p] = port_mshr_back[p].valid;
      back_trk      = back_trk | (port_mshr_back[p].valid ? port_mshr_back[p].trk : '0);
    end
    back_row     = row(back_trk);
    back_primary = |(back_ports & port_bit(entry_q[back_row].port)) &&
                   state_q[back_row] == TrkReplay && !served_q[back_row];
    back_members = back_ports & merged_q[back_row];
  end

  // ===========================================================================
  // Replays passing T2
  // ===========================================================================
  // The replay is known by its tracker, port and line. A port keeps the slot
  // of a woken primary until the replay is done, and holds at most one
  // request per line, which is the merged one. The line matches when the
  // address search of the same operation found this tracker at T2.
  logic     [NumBanks-1:0] lookup_hit_t3_q;
  trk_idx_t                lookup_trk_t3_q [NumBanks];
  logic     [NumBanks-1:0] lookup_last_t3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_hit_t3_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        lookup_hit_t3_q[b] <= mshr_tag_lookup_t2[b].hit;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (mshr_tag_lookup_t2[b].hit) begin
        lookup_trk_t3_q[b]  <= mshr_tag_lookup_t2[b].trk;
        lookup_last_t3_q[b] <= mshr_tag_member_t2[b].last;
      end
    end
  end

  // Primary wakes that left one and two cycles ago. A port with no return
  // slot for the woken read reports its back two cycles after the wake left.
  logic     [1:0] primary_left_q;
  trk_idx_t       primary_left_trk_q[2];

  // Snoop parked at T3 in this cycle
  function automatic logic parked_now(trk_idx_t trk);
    logic hit;
    hit = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      hit |= tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcSnoop &&
             tag_outcome_t3[b].outcome == OutParkTrk && tag_outcome_t3[b].trk == trk;
    end
    return hit;
  endfunction

  logic [NumBanks-1:0] t3_primary;
  logic [NumBanks-1:0] t3_member;
  logic [NumBanks-1:0] t3_wake;
  logic [NumBanks-1:0] t3_snoop;
  logic [NumBanks-1:0] t3_settle;
  logic [NumBanks-1:0] t3_reserve;
  logic [NumBanks-1:0] t3_reserved_primary;
  port_vec_t           t3_clear   [NumBanks];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      trk_idx_t                   trk;
      logic                       match;
      port_vec_t                  left;
      logic     [RowWidth-1:0]    r;
      trk     = tag_outcome_t3[b].trk;
      r       = row(trk);
      match   = tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcPort && in_range(trk) &&
                state_q[r] == TrkReplay && lookup_hit_t3_q[b] && lookup_trk_t3_q[b] == trk;
      left    = merged_q[r] & ~port_bit(tag_outcome_t3[b].port) &
                ~(names(back_ports != '0, back_trk, trk) ? back_members : '0);

      t3_primary[b] = match && entry_q[r].port == tag_outcome_t3[b].port &&
                      entry_q[r].slot == tag_outcome_t3[b].slot && !served_q[r] &&
                      tag_outcome_t3[b].outcome inside {OutDone, OutError};
      t3_member[b] = match && |(merged_q[r] & port_bit(tag_outcome_t3[b].port)) && woken_q[r] &&
                     tag_outcome_t3[b].outcome inside {OutDone, OutError};
      t3_wake[b] = t3_primary[b] && merged_q[r] != '0 && !snoop_q[r];
      t3_snoop[b] = tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcSnoop &&
                    tag_outcome_t3[b].outcome == OutParkTrk && in_range(trk);
      t3_clear[b] = t3_member[b] ? port_bit(tag_outcome_t3[b].port) : '0;

      // A snoop that parks on a filled read tracker after its read primary
      // was woken does not wait for that read. The tracker settles and
      // leaves the line pending for the read. A wake that left in the last
      // two cycles is settled by the wake check instead, once a back can no
      // longer come.
      t3_reserve[b] = t3_snoop[b] && state_q[r] == TrkReplay && !served_q[r] &&
                      entry_q[r].primary_kind == OpRead && !hold_q[r] &&
                      !names(primary_left_q[0], primary_left_trk_q[0], trk) &&
                      !names(primary_left_q[1], primary_left_trk_q[1], trk);

      // The read primary of a reserve settle passes T2. A decision that was
      // made before the settle could be seen kept the pending bit, which the
      // settle then clears.
      t3_reserved_primary[b] = tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcPort &&
                               in_range(trk) && reserve_q[r] && state_q[r] == TrkQueued &&
                               lookup_hit_t3_q[b] && lookup_trk_t3_q[b] == trk &&
                               entry_q[r].port == tag_outcome_t3[b].port &&
                               entry_q[r].slot == tag_outcome_t3[b].slot &&
                               tag_outcome_t3[b].outcome == OutDone;

      // A tracker that had merged requests keeps its line pending past the
      // last replay and settles through the fill lane, which clears the bit.
      // With a snoop waiting, the merged requests go back at the release.
      t3_settle[b] = (t3_primary[b] && merged_q[r] != '0 && snoop_q[r]) ||
                     (t3_member[b] && served_q[r] && left == '0);

      table_replay_free[b].valid = t3_primary[b] && merged_q[r] == '0;
      table_replay_free[b].trk = trk;
      table_replay_free[b].addr = tag_outcome_t3[b].addr;
      table_replay_free[b].broadcast = 1'b1;
      table_replay_free[b].credit = op_takes_credit(entry_q[r].primary_kind);
      table_replay_free[b].part = entry_q[r].part;
    end
  end

  // A member replay and a back of one tracker in one cycle settle it once
  logic                  back_wake;
  logic                  back_settle;
  port_vec_t             back_left;
  logic                  back_by_t3;

  always_comb begin
    back_left  = merged_q[back_row] & ~back_members;
    back_by_t3 = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (names(t3_member[b], tag_outcome_t3[b].trk, back_trk)) begin
        back_left  = back_left & ~t3_clear[b];
        back_by_t3 = back_by_t3 || t3_settle[b];
      end
    end
    back_wake   = back_primary && merged_q[back_row] != '0 && !snoop_q[back_row];
    back_settle = (back_primary || (back_members != '0 && served_q[back_row])) &&
                  (back_left == '0 || (back_primary && snoop_q[back_row])) && !back_by_t3;
  end

  // ===========================================================================
  // Merge wakes
  // ===========================================================================
  logic              [ WakePush-1:0] wake_push;
  logic              [WakeWidth-1:0] wake_push_data[WakePush];
  trk_idx_t                          wake_push_trk [WakePush];
  logic              [WakeWidth-1:0] wake_head_raw;
  merge_wake_entry_t                 wake_head;
  merge_wake_entry_t                 wake_out;
  logic                              wake_empty;
  logic              [RowWidth-1:0]  wake_row;
  logic                              wake_pop;
  logic                              pop_settle;
  // The queue holds one wake per tracker at most and is read at the head
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [WakeWidth-1:0] wake_second_raw;
  logic              [$clog2(NumTrackers+1)-1:0] wake_count;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [MaxPorts-1:0] port_wide(port_vec_t ports);
    return MaxPorts'(ports);
  endfunction

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      merge_wake_entry_t entry;
      logic [RowWidth-1:0] r;
      r             = row(tag_outcome_t3[b].trk);
      entry.trk     = tag_outcome_t3[b].trk;
      entry.ports   = port_wide(merged_q[r]);
      entry.retry   = 1'b0;
      entry.primary = 1'b0;
      wake_push[b]      = t3_wake[b];
      wake_push_data[b] = entry;
      wake_push_trk[b]  = entry.trk;
    end
    begin
      merge_wake_entry_t entry;
      logic [RowWidth-1:0] r;
      r             = row(fill_table_f2.trk);
      entry.trk     = fill_table_f2.trk;
      entry.ports   = fill_table_f2.wake_primary ? port_wide(port_bit(entry_q[r].port)) :
                                                   port_wide(merged_q[r]);
      entry.retry   = !fill_table_f2.wake_primary;
      entry.primary = fill_table_f2.wake_primary;
      wake_push[NumBanks]      = fill_table_f2.valid && fill_table_f2.wake;
      wake_push_data[NumBanks] = entry;
      wake_push_trk[NumBanks]  = entry.trk;
    end
    begin
      merge_wake_entry_t entry;
      entry.trk     = back_trk;
      entry.ports   = port_wide(merged_q[back_row]);
      entry.retry   = 1'b0;
      entry.primary = 1'b0;
      wake_push[NumBanks+1]      = back_wake;
      wake_push_data[NumBanks+1] = entry;
      wake_push_trk[NumBanks+1]  = entry.trk;
    end
  end

  // Wakes are decided from the T3 outcome, a back and F2 through a row select,
  // so they enter the queue one cycle later. The hold bit is set at the
  // decision and keeps a second wake of the tracker out meanwhile.
  logic [ WakePush-1:0] wake_push_q;
  logic [WakeWidth-1:0] wake_push_data_q[WakePush];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_push_q <= '0;
      for (int unsigned k = 0; k < WakePush; k++) begin
        wake_push_data_q[k] <= '0;
      end
    end else begin
      wake_push_q <= wake_push;
      for (int unsigned k = 0; k < WakePush; k++) begin
        if (wake_push[k]) begin
          wake_push_data_q[k] <= wake_push_data[k];
        end
      end
    end
  end

  dh_mshr_queue #(
      .Depth  (NumTrackers),
      .Width  (WakeWidth),
      .NumPush(WakePush)
  ) u_wake_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (wake_push_q),
      .push_data  (wake_push_data_q),
      .pop        (wake_pop),
      .pop_data   (wake_head_raw),
      .second_data(wake_second_raw),
      .empty      (wake_empty),
      .count      (wake_count)
  );

  assign wake_head  = merge_wake_entry_t'(wake_head_raw);
  assign wake_row   = row(wake_head.trk);
  assign wake_pop   = !wake_empty;

  // Merged requests not yet woken go back to their ports when a snoop waits
  // on the tracker, so that the snoop does not wait for their replays
  always_comb begin
    wake_out       = wake_head;
    wake_out.retry = wake_head.retry ||
                     (!wake_head.primary && (snoop_q[wake_row] || parked_now(wake_head.trk)));
  end

  assign table_wake_pop  = wake_pop;
  assign table_wake_head = wake_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primary_left_q <= '0;
    end else begin
      primary_left_q <= {primary_left_q[0], wake_pop && wake_head.primary};
    end
  end

  always_ff @(posedge clk) begin
    primary_left_trk_q[0] <= wake_head.trk;
    primary_left_trk_q[1] <= primary_left_trk_q[0];
  end

  // Primary wake check: a snoop parked by the second cycle after the read
  // primary was woken, with no back from its port, settles the tracker
  logic                wake_check;
  logic [RowWidth-1:0] wake_check_row;

  assign wake_check_row = row(primary_left_trk_q[1]);
  assign wake_check     = primary_left_q[1] && state_q[wake_check_row] == TrkReplay &&
                          !served_q[wake_check_row] &&
                          (snoop_q[wake_check_row] || parked_now(primary_left_trk_q[1])) &&
                          !names(back_primary, back_trk, primary_left_trk_q[1]);

  // A write held at F2 in the cycle its wake leaves is settled by that wake
  assign pop_settle = wake_pop && wake_out.retry &&
                      ((served_q[wake_row] && state_q[wake_row] == TrkReplay) ||
                       names(fill_table_f2.valid && fill_table_f2.served, fill_table_f2.trk,
                             wake_head.trk));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_port_merge_wake <= '0;
    end else begin
      mshr_port_merge_wake.valid <= wake_pop;
      if (wake_pop) begin
        mshr_port_merge_wake.trk   <= wake_out.trk;
        mshr_port_merge_wake.ports <= wake_out.ports;
        mshr_port_merge_wake.retry <= wake_out.retry;
      end
    end
  end

  // Settled trackers go to the release through the completion queue
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      table_settle[b].valid   = t3_settle[b] || t3_reserve[b];
      table_settle[b].trk     = tag_outcome_t3[b].trk;
      table_settle[b].bank    = tag_outcome_t3[b].addr[BankWidth-1:0];
      table_settle[b].reserve = t3_reserve[b];
    end
    table_settle[NumBanks].valid     = back_settle;
    table_settle[NumBanks].trk       = back_trk;
    table_settle[NumBanks].bank      = entry_q[back_row].addr[BankWidth-1:0];
    table_settle[NumBanks].reserve   = 1'b0;
    table_settle[NumBanks+1].valid   = pop_settle;
    table_settle[NumBanks+1].trk     = wake_head.trk;
    table_settle[NumBanks+1].bank    = entry_q[wake_row].addr[BankWidth-1:0];
    table_settle[NumBanks+1].reserve = 1'b0;
    table_settle[NumBanks+2].valid   = wake_check;
    table_settle[NumBanks+2].trk     = primary_left_trk_q[1];
    table_settle[NumBanks+2].bank    = entry_q[wake_check_row].addr[BankWidth-1:0];
    table_settle[NumBanks+2].reserve = 1'b1;
  end

  // ===========================================================================
  // Tracker state
  // ===========================================================================
  logic [NumTrackers-1:0] alloc_hit;
  logic [NumTrackers-1:0] done_hit;
  logic [NumTrackers-1:0] free_hit;

  always_comb begin
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      alloc_hit[t] = 1'b0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        alloc_hit[t] = alloc_hit[t] ||
            names(tag_mshr_alloc_t3[b].valid, tag_mshr_alloc_t3[b].trk, TrkIdxWidth'(t));
      end
      done_hit[t] = 1'b0;
      for (int unsigned k = 0; k < NumDone; k++) begin
        done_hit[t] = done_hit[t] || names(table_done[k].valid, table_done[k].trk, TrkIdxWidth'(t));
      end
      free_hit[t] =
          names(fill_table_f2.valid && fill_table_f2.free, fill_table_f2.trk, TrkIdxWidth'(t));
      for (int unsigned b = 0; b < NumBanks; b++) begin
        free_hit[t] = free_hit[t] ||
            names(table_replay_free[b].valid, table_replay_free[b].trk, TrkIdxWidth'(t));
      end
    end
  end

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
      pulled_q    <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        if (alloc_hit[t]) begin
          state_q[t]     <= TrkWait;
          go_seen_q[t]   <= 1'b0;
          go_state_q[t]  <= GoI;
          data_seen_q[t] <= 1'b0;
          pull_done_q[t] <= 1'b0;
          pulled_q[t]    <= 1'b0;
        end else begin
          if (names(h2drx_mshr_go.valid, h2drx_mshr_go.trk, TrkIdxWidth'(t))) begin
            go_seen_q[t]  <= 1'b1;
            go_state_q[t] <= h2drx_mshr_go.state;
          end
          if (names(h2drx_mshr_data.valid, h2drx_mshr_data.trk, TrkIdxWidth'(t))) begin
            data_seen_q[t] <= 1'b1;
          end
          // every response for a tracker on this bus is a pull
          if (names(
                  h2drx_evict_rsp.valid && h2drx_evict_rsp.to_tracker,
                  h2drx_evict_rsp.trk,
                  TrkIdxWidth'(t)
              )) begin
            pulled_q[t] <= 1'b1;
          end
          if (names(
                  evict_mshr_pull_done.valid, evict_mshr_pull_done.trk, TrkIdxWidth'(t)
              ) && state_q[t] == TrkWait && trk_is_write(
                  entry_q[t].kind
              )) begin
            pull_done_q[t] <= 1'b1;
          end
          if (done_hit[t]) begin
            state_q[t] <= TrkQueued;
          end
          if (names(
                  fill_table_f2.valid && fill_table_f2.replay, fill_table_f2.trk, TrkIdxWidth'(t)
              )) begin
            state_q[t] <= TrkReplay;
          end
          for (int unsigned k = 0; k < NumSettle; k++) begin
            if (names(table_settle[k].valid, table_settle[k].trk, TrkIdxWidth'(t))) begin
              state_q[t] <= TrkQueued;
            end
          end
          if (free_hit[t]) begin
            state_q[t] <= TrkIdle;
          end
        end

        if (alloc_hit[t]) begin
          addr_live_q[t] <= 1'b1;
          for (int unsigned b = 0; b < NumBanks; b++) begin
            if (names(tag_mshr_alloc_t3[b].valid, tag_mshr_alloc_t3[b].trk, TrkIdxWidth'(t))) begin
              addr_live_q[t] <= tag_mshr_alloc_t3[b].kind != TrkCacheFlush;
            end
          end
        end else if (free_hit[t]) begin
          addr_live_q[t] <= 1'b0;
        end
      end
    end
  end

  // Merge lists
  logic      [NumTrackers-1:0] fresh;
  port_vec_t                   merge_add  [NumTrackers];
  port_vec_t                   merge_clear[NumTrackers];
  logic      [NumTrackers-1:0] push_hit;

  always_comb begin
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      // A re-issue keeps its merge state until the send-back wake leaves
      fresh[t] = alloc_hit[t] && state_q[t] == TrkIdle;
      merge_add[t]   = '0;
      merge_clear[t] = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (names(tag_mshr_merge_t3[b].valid, tag_mshr_merge_t3[b].trk, TrkIdxWidth'(t))) begin
          merge_add[t] |= port_bit(tag_mshr_merge_t3[b].port);
        end
        if (names(t3_member[b], tag_outcome_t3[b].trk, TrkIdxWidth'(t))) begin
          merge_clear[t] |= port_bit(tag_outcome_t3[b].port);
        end
      end
      if (names(back_ports != '0, back_trk, TrkIdxWidth'(t))) begin
        merge_clear[t] |= back_members;
      end
      // Requests still merged at a settle go back with the release
      for (int unsigned k = 0; k < NumSettle; k++) begin
        if (names(table_settle[k].valid, table_settle[k].trk, TrkIdxWidth'(t))) begin
          merge_clear[t] = '1;
        end
      end
      if (names(wake_pop && wake_out.retry, wake_head.trk, TrkIdxWidth'(t))) begin
        merge_clear[t] |= port_vec_t'(wake_head.ports);
      end
      push_hit[t] = 1'b0;
      for (int unsigned k = 0; k < WakePush; k++) begin
        push_hit[t] = push_hit[t] || names(wake_push[k], wake_push_trk[k], TrkIdxWidth'(t));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        merged_q[t] <= '0;
      end
      woken_q      <= '0;
      served_q     <= '0;
      snoop_q      <= '0;
      hold_q       <= '0;
      filled_q     <= '0;
      reserve_q    <= '0;
      clear_owed_q <= '0;
      primary_back_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        if (fresh[t]) begin
          merged_q[t]     <= '0;
          woken_q[t]      <= 1'b0;
          served_q[t]     <= 1'b0;
          snoop_q[t]      <= 1'b0;
          hold_q[t]       <= 1'b0;
          filled_q[t]     <= 1'b0;
          reserve_q[t]    <= 1'b0;
          clear_owed_q[t] <= 1'b0;
          primary_back_q[t] <= 1'b0;
        end else begin
          merged_q[t] <= (merged_q[t] | merge_add[t]) & ~merge_clear[t];
          if (names(
                  wake_pop && !wake_out.retry && !wake_head.primary, wake_head.trk, TrkIdxWidth'(t)
              )) begin
            woken_q[t] <= 1'b1;
          end
          for (int unsigned k = 0; k < NumSettle; k++) begin
            if (names(
                    table_settle[k].valid && table_settle[k].reserve,
                    table_settle[k].trk,
                    TrkIdxWidth'(t)
                )) begin
              reserve_q[t] <= 1'b1;
            end
          end
          for (int unsigned b = 0; b < NumBanks; b++) begin
            if (names(t3_primary[b], tag_outcome_t3[b].trk, TrkIdxWidth'(t))) begin
              served_q[t] <= 1'b1;
            end
            if (names(t3_snoop[b], tag_outcome_t3[b].trk, TrkIdxWidth'(t))) begin
              snoop_q[t] <= 1'b1;
            end
            if (names(
                    t3_reserved_primary[b] && !lookup_last_t3_q[b],
                    tag_outcome_t3[b].trk,
                    TrkIdxWidth'(t)
                )) begin
              clear_owed_q[t] <= 1'b1;
            end
          end
          if (names(back_primary, back_trk, TrkIdxWidth'(t))) begin
            primary_back_q[t] <= 1'b1;
          end
          if (names(
                  back_primary, back_trk, TrkIdxWidth'(t)
              ) || names(
                  fill_table_f2.valid && fill_table_f2.served, fill_table_f2.trk, TrkIdxWidth'(t)
              )) begin
            served_q[t] <= 1'b1;
          end
          if (names(wake_pop, wake_head.trk, TrkIdxWidth'(t))) begin
            hold_q[t] <= 1'b0;
          end
          if (names(fill_table_f2.valid, fill_table_f2.trk, TrkIdxWidth'(t))) begin
            filled_q[t] <= 1'b1;
          end
          if (push_hit[t]) begin
            hold_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  // Fields written at allocation only
  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (tag_mshr_alloc_t3[b].valid) begin
        entry_q[row(
            tag_mshr_alloc_t3[b].trk
        )] <=
        '{
            kind: tag_mshr_alloc_t3[b].kind,
            addr: tag_mshr_alloc_t3[b].addr,
            group: tag_mshr_alloc_t3[b].way[WayWidth-1],
            primary_kind: tag_mshr_alloc_t3[b].primary_kind,
            port: tag_mshr_alloc_t3[b].port,
            slot: tag_mshr_alloc_t3[b].slot,
            part: tag_mshr_alloc_t3[b].part,
            pull_valid: tag_mshr_alloc_t3[b].pull_valid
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
      if (h2drx_mshr_go.valid) begin
        mshr_evict_pull_cancel.trk <= h2drx_mshr_go.trk;
      end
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
      mshr_h2drx_status[t].go_err    = go_seen_q[t] && go_state_q[t] == GoErr;
      mshr_h2drx_status[t].data_seen = data_seen_q[t];
      mshr_h2drx_status[t].pulled    = pulled_q[t];
      mshr_csr_trk_live[t]           = state_q[t] != TrkIdle;
    end
  end

  assign table_addr_live = addr_live_q;
  assign table_go_seen   = go_seen_q;

  always_comb begin
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      table_merge_open[t] = state_q[t] == TrkWait && addr_live_q[t] && !snoop_q[t] &&
                            trk_merges_reads(entry_q[t].kind);
      table_replay[t]     = state_q[t] == TrkReplay;
      table_merged[t]     = merged_q[t];
      // A merge decided while the tracker completed lands a cycle after its
      // queue pick can read this, so the T3 record counts at once
      table_has_merged[t] = merged_q[t] != '0 || merge_add[t] != '0;
      // In a fill queue with a snoop parked on it
      table_parked_fill[t] = snoop_q[t] && state_q[t] == TrkQueued && !filled_q[t] &&
                             trk_fills_ram(entry_q[t].kind) && go_is_cacheable(go_state_q[t]);
    end
  end

  // A wake decided or queued and not leaving in this cycle
  always_comb begin
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      table_wake_pending[t] = hold_q[t] && !names(wake_pop, wake_head.trk, TrkIdxWidth'(t));
    end
  end

  assign table_woken    = woken_q;
  assign table_snoop    = snoop_q;
  assign table_reserve  = reserve_q;
  assign table_reserved = reserve_q & ~clear_owed_q;
  assign table_primary_back = primary_back_q;

endmodule
