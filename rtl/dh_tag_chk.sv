// -----------------------------------------------------------------------------
// dh_tag_chk.sv : tag pipeline assertions, bound into each bank
// -----------------------------------------------------------------------------
module dh_tag_chk
  import dh_pkg::*;
(
    // the checks read a few fields of each struct
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         clk,
    input logic         rst_n,
    input logic         t2_valid_q,
    input pipe_op_t     t2_op_q,
    input outcome_t     tag_outcome_t3,
    input data_op_t     tag_data_op_t2,
    input trk_alloc_t   trk_alloc,
    input trk_merge_t   trk_merge,
    input evict_alloc_t evict_alloc,
    input evict_snoop_t evict_snoop,
    input trk_offer_t   trk_offer,
    input trk_alloc_t   trk_alloc_q,
    input evict_alloc_t evict_alloc_q,
    input evict_offer_t evict_offer,
    input pull_offer_t  pull_offer,
    input logic         tag_we,
    input way_idx_t     tag_way,
    input way_mask_t    pend_fwd,
    input way_mask_t    pend_new,
    input way_mask_t    kept_fwd,
    input way_mask_t    kept_new,
    input way_mask_t    own_fwd,
    input way_mask_t    stuck_fwd,
    input way_mask_t    held_fwd,
    input logic         head_t2,
    input way_mask_t    busy_fwd,
    input way_mask_t    match_fwd,
    input mesi_e        state_fwd          [NumWays],
    input mesi_e        state_new          [NumWays],
    input part_cfg_t    cfg,
    input evict_lookup_t evict_lookup,
    input logic         csr_tag_flush_hold,
    input line_addr_t   csr_tag_flush_addr,
    input outcome_t     outcome
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ===========================================================================
  // Outcome per op
  // ===========================================================================
  a_outcome_follows_op :
  assert property (@(posedge clk) disable iff (!rst_n) t2_valid_q |=> tag_outcome_t3.valid);

  a_no_outcome_without_op :
  assert property (@(posedge clk) disable iff (!rst_n) !t2_valid_q |=> !tag_outcome_t3.valid);

  a_owned_allocates :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && outcome.outcome == OutOwned) |->
      trk_alloc.valid != trk_merge.valid);

  a_merge_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_merge.valid |-> t2_valid_q && outcome.outcome == OutOwned &&
                                !t2_op_q.replay && t2_op_q.src == SrcPort &&
                                trk_merge.port == t2_op_q.port);

  // ===========================================================================
  // Allocations use offered resources
  // ===========================================================================
  // A write re-issued after GO-I keeps the tracker named by its replay
  a_alloc_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_alloc.valid |-> t2_valid_q &&
      ((trk_offer.valid && trk_alloc.trk == trk_offer.trk) ||
       (t2_op_q.replay && trk_alloc.trk == t2_op_q.trk &&
        trk_alloc.kind inside {TrkWrInv, TrkItoMWr})));

  a_evict_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    evict_alloc.valid |-> t2_valid_q && evict_offer.valid &&
                                  evict_alloc.evict == evict_offer.evict &&
                                  evict_offer.part_ok[evict_alloc.part]);

  a_pull_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_alloc.pull_valid |-> pull_offer.valid &&
                                      trk_alloc.pull == pull_offer.pull);

  a_evict_reads_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
    evict_alloc.valid |-> tag_data_op_t2.valid && tag_data_op_t2.kind == DataVictim);

  a_snoop_entry_only_for_snoop :
  assert property (@(posedge clk) disable iff (!rst_n)
    evict_snoop.valid |-> t2_valid_q && t2_op_q.kind == OpSnoop);

  // ===========================================================================
  // Victims and data ports
  // ===========================================================================
  // ===========================================================================
  // Pending bits
  // ===========================================================================
  // Only a replay clears a pending bit at T2: the own replay of a tracker, or
  // the read of a tracker that was released ahead of it. A snoop may change
  // the line's state but leaves the bit.
  a_pending_cleared_by_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && ((pend_fwd & ~pend_new) != '0)) |->
      t2_op_q.replay && t2_op_q.src == SrcPort && ((pend_fwd & ~pend_new & ~match_fwd) == '0));

  a_victim_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && tag_we) |-> !pend_fwd[tag_way] && !busy_fwd[tag_way]);

  // ===========================================================================
  // Kept ways
  // ===========================================================================
  way_mask_t valid_fwd;
  way_mask_t valid_new;
  way_mask_t kept_counted;
  way_mask_t kept_dropped;
  logic      allocating;
  logic      set_full;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      valid_fwd[w] = state_fwd[w] != MesiI;
      valid_new[w] = state_new[w] != MesiI;
    end
    kept_counted = cfg.way_mask & kept_fwd & ~held_fwd;
    kept_dropped = kept_fwd & ~kept_new & valid_new;
    allocating   = t2_op_q.alloc && !cfg.no_alloc && (cfg.way_mask != '0);
    set_full     = (cfg.way_mask & ~pend_fwd & ~kept_counted) == '0;
  end

  a_kept_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    t2_valid_q |-> (kept_fwd & ~valid_fwd) == '0);

  a_kept_not_set_at_t2 :
  assert property (@(posedge clk) disable iff (!rst_n) t2_valid_q |-> (kept_new & ~kept_fwd) == '0);

  // A line that stays valid loses its kept bit only to the read of its port
  a_kept_cleared_by_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && (kept_dropped != '0)) |->
      (t2_op_q.kind == OpRead) && (outcome.outcome == OutDone) &&
      ((kept_dropped & ~(match_fwd & own_fwd)) == '0));

  a_kept_read_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && (t2_op_q.kind == OpRead) && (outcome.outcome == OutDone)) |->
      (kept_new & match_fwd & own_fwd) == '0);

  a_kept_read_not_merged :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_merge.valid && (t2_op_q.kind == OpRead)) |-> (match_fwd & kept_fwd & own_fwd) == '0);

  // A kept way is a victim while its port holds R, and otherwise only of a
  // port's oldest atomic past a full set
  a_victim_not_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && tag_we && kept_fwd[tag_way] && !held_fwd[tag_way]) |->
      (t2_op_q.kind == OpAtomic) && head_t2 && stuck_fwd[tag_way] && set_full);

  a_curr_read_escape :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_alloc.valid && (trk_alloc.kind == TrkRdCurr) && allocating) |->
      head_t2 && set_full && ((kept_counted & stuck_fwd) != '0));

  a_write_bypass_escape :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_alloc.valid && (trk_alloc.kind inside {TrkWrInv, TrkItoMWr, TrkWrCur}) &&
     allocating && !t2_op_q.replay) |->
      set_full && (kept_counted != '0));

  // A write never parks on a full set with a kept way
  a_full_set_write_bypassed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && t2_op_q.src == SrcPort && t2_op_q.kind == OpWrite &&
     outcome.outcome == OutParkSet && ((pend_fwd & match_fwd) == '0) && allocating) |->
      !set_full || (kept_counted == '0));

  a_data_op_in_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tag_data_op_t2.valid && tag_data_op_t2.kind != DataPull) |->
      t2_op_q.groups[tag_data_op_t2.way[WayWidth-1]]);

  // ===========================================================================
  // Offer index never taken twice
  // ===========================================================================
  a_trk_offer_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_alloc.valid && trk_alloc_q.valid && !t2_op_q.replay) |-> trk_alloc.trk != trk_alloc_q.trk);

  a_evict_offer_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    (evict_alloc.valid && evict_alloc_q.valid) |-> evict_alloc.evict != evict_alloc_q.evict);

  a_pull_offer_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_alloc.pull_valid && trk_alloc_q.pull_valid) |-> trk_alloc.pull != trk_alloc_q.pull);

  // ===========================================================================
  // Flush by address
  // ===========================================================================
  way_mask_t  line_held;
  logic       hold_t2;
  line_addr_t hold_addr_t2;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      line_held[w] = match_fwd[w] && ((state_fwd[w] != MesiI) || pend_fwd[w]);
    end
  end

  a_clflush_line_gone :
  assert property (@(posedge clk) disable iff (!rst_n)
    (trk_alloc.valid && trk_alloc.kind == TrkClFlush) |->
      (line_held == '0) && !evict_lookup.hit);

  // the hold is sampled at T1
  always_ff @(posedge clk) begin
    hold_t2      <= csr_tag_flush_hold;
    hold_addr_t2 <= csr_tag_flush_addr;
  end

  a_flush_line_not_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && t2_op_q.src == SrcPort && hold_t2 && t2_op_q.addr == hold_addr_t2) |->
      !trk_merge.valid && !tag_we &&
      (!trk_alloc.valid || (t2_op_q.replay && trk_alloc.trk == t2_op_q.trk)));

  // ===========================================================================
  // Parked ops have a wake-up
  // ===========================================================================
  a_park_flush_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && outcome.outcome == OutParkFlush) |-> cfg.no_alloc || hold_t2);

  a_park_set_on_busy_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && t2_op_q.src == SrcPort && outcome.outcome == OutParkSet) |->
      ((pend_fwd & match_fwd) != '0) ||
      (((pend_fwd | busy_fwd | kept_fwd) & cfg.way_mask) != '0));

  a_atomic_no_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && t2_op_q.kind == OpAtomic && cfg.way_mask == '0) |->
      !trk_alloc.valid && !tag_we);

  a_snoop_no_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    (t2_valid_q && t2_op_q.kind == OpSnoop) |-> !tag_we && !trk_alloc.valid);

endmodule

bind dh_tag_bank dh_tag_chk u_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .t2_valid_q          (t2_valid_q),
    .t2_op_q             (t2_op_q),
    .tag_outcome_t3      (tag_outcome_t3),
    .tag_data_op_t2      (tag_data_op_t2),
    .trk_alloc           (trk_alloc),
    .trk_merge           (trk_merge),
    .evict_alloc         (evict_alloc),
    .evict_snoop         (evict_snoop),
    .trk_offer           (trk_offer),
    .trk_alloc_q         (trk_alloc_q),
    .evict_alloc_q       (evict_alloc_q),
    .evict_offer         (evict_offer),
    .pull_offer          (pull_offer),
    .tag_we              (tag_we),
    .tag_way             (tag_way),
    .pend_fwd            (row_fwd.pend),
    .pend_new            (pend_new),
    .kept_fwd            (row_fwd.kept),
    .kept_new            (kept_new),
    .own_fwd             (t2_own_q),
    .stuck_fwd           (t2_stuck_q),
    .held_fwd            (t2_held_q),
    .head_t2             (t2_head_q),
    .busy_fwd            (t2_busy_q),
    .match_fwd           (t2_match_q),
    .state_fwd           (state_fwd),
    .state_new           (state_new),
    .cfg                 (t2_cfg_q),
    .evict_lookup        (evict_lookup),
    .csr_tag_flush_hold  (csr_tag_flush_hold),
    .csr_tag_flush_addr  (csr_tag_flush_addr),
    .outcome             (outcome)
);
