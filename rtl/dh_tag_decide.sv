// -----------------------------------------------------------------------------
// dh_tag_decide.sv : T2 hit, allocate, park and snoop decision
// -----------------------------------------------------------------------------
module dh_tag_decide
  import dh_pkg::*;
(
    // structs carry fields for other units; the decision reads a subset
    /* verilator lint_off UNUSEDSIGNAL */
    input  pipe_op_t            op,
    input  part_cfg_t           cfg,
    input  logic                flush_held,
    input  set_idx_t            set,
    input  mesi_e               way_state   [NumWays],
    input  way_mask_t           way_pend,
    input  way_mask_t           way_kept,
    input  way_mask_t           victim_allowed,
    input  way_mask_t           kept_taken,
    input  way_mask_t           kept_read_vec,
    input  logic                take_kept,
    input  logic                curr_read,
    input  logic                bypass_write,
    input  way_mask_t           way_match,
    input  way_mask_t           way_busy,
    input  part_idx_t           way_owner   [NumWays],
    input  line_addr_t          way_addr    [NumWays],
    input  logic          [6:0] plru,
    input  trk_lookup_t         trk_lookup,
    input  evict_offer_t        evict_offer,
    input  pull_offer_t         pull_offer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  trk_member_t         trk_member,
    input  trk_offer_t          trk_offer,
    input  evict_lookup_t       evict_lookup,
    input  evict_offer2_t       evict_offers,
    input  logic                evict_second,
    input  pull_offer2_t        pull_offers,
    input  logic                pull_second,
    // decision
    output outcome_t            outcome,
    output perf_event_t         perf,
    output data_op_t            data_op,
    output trk_alloc_t          trk_alloc,
    output trk_merge_t          trk_merge,
    output evict_alloc_t        evict_alloc,
    output evict_snoop_t        evict_snoop,
    // row writes
    output mesi_e               state_new   [NumWays],
    output way_mask_t           pend_new,
    output way_mask_t           kept_new,
    output logic                plru_we,
    output logic          [6:0] plru_new,
    output logic                tag_we,
    output way_idx_t            tag_way,
    output logic                rmw_busy,
    output way_idx_t            rmw_way
);

  // ===========================================================================
  // Tables
  // ===========================================================================
  function automatic logic [6:0] plru_touch(logic [6:0] bits, way_idx_t way);
    logic [6:0] result;
    result                        = bits;
    result[0]                     = ~way[2];
    result[3'd1+{2'b0, way[2]}]   = ~way[1];
    result[3'd3+{1'b0, way[2:1]}] = ~way[0];
    return result;
  endfunction

  function automatic mesi_e snoop_final(h2d_snp_opcode_e opcode, mesi_e held_state);
    mesi_e result;
    unique case (opcode)
      SnpInv:  result = MesiI;
      SnpCur:  result = (held_state == MesiM) ? MesiS : held_state;
      default: result = (held_state == MesiI) ? MesiI : MesiS;
    endcase
    return result;
  endfunction

  function automatic way_idx_t first_way(way_mask_t mask);
    way_idx_t result;
    result = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (mask[w]) begin
        result = way_idx_t'(w);
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Row summary
  // ===========================================================================
  way_mask_t way_valid;
  way_mask_t line_vec;
  way_mask_t pend_vec;
  way_idx_t  hit_way;
  mesi_e     hit_state;
  logic      hit_in_groups;
  logic      own_replay;
  logic      reissue;
  logic      merge_ok;
  logic      other_trk;
  logic      allocating;
  logic      victim_found;
  logic      plru_found;
  way_idx_t  plru_way;
  logic      kept_read;
  way_idx_t  victim_way;
  mesi_e     victim_state;
  logic      victim_dirty;
  logic      victim_in_groups;
  logic      trk_ok;
  logic      evict_ok;
  logic      pull_ok;
  logic      go_cacheable;
  logic      go_lost;
  way_idx_t  flush_way;
  way_idx_t  owner_way;
  mesi_e     prior;
  mesi_e     final_state;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      way_valid[w] = (way_state[w] != MesiI);
    end
    line_vec = way_match & way_valid & ~way_pend;
    pend_vec = way_match & way_pend;
    hit_way = first_way(way_match & (way_valid | way_pend));
    hit_state = way_state[hit_way];
    hit_in_groups = op.groups[hit_way[WayWidth-1]];
    // A read primary freed at F2 finds its old index reused by another
    // request only as a stranger, because the tracker names its own replays.
    own_replay    = op.replay && trk_lookup.hit && (trk_lookup.trk == op.trk) && trk_member.own;
    reissue       = own_replay && (op.kind == OpWrite) && trk_lookup.go_seen &&
                    (trk_lookup.go_state == GoI) &&
                    ((trk_lookup.kind == TrkRdOwn) || (trk_lookup.kind == TrkRdOwnNoData));
    other_trk = trk_lookup.hit && !own_replay;
    allocating = (op.kind == OpAtomic) || (op.alloc && !cfg.no_alloc && (cfg.way_mask != '0));
    merge_ok   = trk_lookup.accepts_merge && !op.replay && (op.src == SrcPort) &&
                 ((op.kind == OpAtomic) ? !cfg.no_alloc : allocating);
    flush_way = (op.kind == OpFlushWay) ? op.flush_way : hit_way;
    // snoops and evictions count against the line's owner
    owner_way = (op.kind inside {OpSnoop, OpFlushWay, OpFlushAddr}) ? flush_way : victim_way;
    go_cacheable  = trk_lookup.go_seen &&
                    ((trk_lookup.go_state == GoS) || (trk_lookup.go_state == GoE) ||
                     (trk_lookup.go_state == GoM));
    go_lost       = trk_lookup.hit && trk_lookup.go_seen &&
                    ((trk_lookup.go_state == GoI) || (trk_lookup.go_state == GoErr));
    kept_read     = kept_read_vec != '0;
  end

  dh_tag_plru u_plru (
      .allowed     (victim_allowed),
      .way_valid   (way_valid),
      .plru        (plru),
      .victim_found(plru_found),
      .victim_way  (plru_way)
  );

  // The oldest atomic of a port takes a way kept for a port that waits on
  // its own oldest request, which breaks a wait across two ports.
  assign victim_found = plru_found || take_kept;
  assign victim_way   = take_kept ? first_way(kept_taken) : plru_way;

  assign victim_state     = way_state[victim_way];
  assign victim_dirty     = (victim_state == MesiE) || (victim_state == MesiM);
  assign victim_in_groups = op.groups[victim_way[WayWidth-1]];

  // ===========================================================================
  // Offer headroom
  // ===========================================================================
  // The eviction entry is charged to the owner of the line that leaves, which
  // may be another partition sharing the way, so its headroom is the one to
  // check. The headroom of both candidates is found for the owner of every way
  // beside the compare that picks a candidate, which leaves the pick and the
  // way of the line as the last muxes.
  part_idx_t  owner_part;
  way_mask_t  evict_way_ok;
  logic [1:0] pull_cand_ok;

  always_comb begin
    owner_part = way_owner[owner_way];
    for (int w = 0; w < NumWays; w++) begin
      evict_way_ok[w] = evict_second ?
          evict_offers.cand[1].valid && evict_offers.cand[1].part_ok[way_owner[w]] :
          evict_offers.cand[0].valid && evict_offers.cand[0].part_ok[way_owner[w]];
    end
    for (int c = 0; c < 2; c++) begin
      pull_cand_ok[c] = pull_offers.cand[c].valid && pull_offers.cand[c].part_ok[op.part];
    end
    evict_ok = evict_way_ok[owner_way];
    pull_ok  = pull_second ? pull_cand_ok[1] : pull_cand_ok[0];
    trk_ok   = trk_offer.valid && op.credit;
  end

  // ===========================================================================
  // Decision
  // ===========================================================================
  // Every branch either commits all of its writes and allocations or none. The
  // data op is planned as if every offer it takes were there, and each branch
  // names the offers it needs.
  data_op_t data_default;
  data_op_t data_plan;
  logic     need_evict;
  logic     need_trk;
  logic     need_pull;

  always_comb begin
    data_default      = '0;
    data_default.set  = set;
    data_default.addr = op.addr;
    data_default.port = op.port;
    data_default.slot = op.slot;
    data_default.part = op.part;
    data_default.amo  = op.amo;
    data_default.uqid = op.uqid;
  end

  always_comb begin
    outcome                = '0;
    outcome.valid          = op.valid;
    outcome.src            = op.src;
    outcome.kind           = op.kind;
    outcome.outcome        = OutRetry;
    outcome.port           = op.port;
    outcome.slot           = op.slot;
    outcome.part           = op.part;
    outcome.addr           = op.addr;
    outcome.trk            = op.trk;
    outcome.snp_idx        = op.snp_idx;
    outcome.uqid           = op.uqid;
    perf                   = '0;
    perf.part              = op.part;
    perf.owner_part        = owner_part;
    data_plan              = data_default;
    need_evict             = 1'b0;
    need_trk               = 1'b0;
    need_pull              = 1'b0;
    trk_alloc              = '0;
    trk_alloc.trk          = trk_offer.trk;
    trk_alloc.addr         = op.addr;
    trk_alloc.primary_kind = op.kind;
    trk_alloc.port         = op.port;
    trk_alloc.slot         = op.slot;
    trk_alloc.part         = op.part;
    trk_alloc.pull         = pull_offer.pull;
    trk_merge              = '0;
    trk_merge.trk          = trk_lookup.trk;
    trk_merge.port         = op.port;
    evict_alloc            = '0;
    evict_snoop            = '0;
    state_new              = way_state;
    pend_new               = way_pend;
    kept_new               = way_kept;
    plru_we                = 1'b0;
    plru_new               = plru_touch(plru, hit_way);
    tag_we                 = 1'b0;
    tag_way                = victim_way;
    rmw_busy               = 1'b0;
    rmw_way                = hit_way;
    prior                  = MesiI;
    final_state            = MesiI;

    if (op.valid) begin
      unique case (op.kind)

        // ---------------------------------------------------------------------
        // Engine read, write, atomic
        // ---------------------------------------------------------------------
        OpRead, OpWrite, OpAtomic: begin
          if (flush_held) begin
            outcome.outcome = OutParkFlush;
          end else if (reissue) begin
            // GO-I took the line away, so the write goes out uncached on the same tracker
            data_plan.valid = 1'b1;
            data_plan.kind  = DataPull;
            data_plan.pull  = pull_offer.pull;
            need_pull       = 1'b1;
            if (!pull_ok) begin
              outcome.outcome = OutParkEvict;
            end else begin
              outcome.outcome      = OutOwned;
              outcome.trk          = op.trk;
              trk_alloc.valid      = 1'b1;
              trk_alloc.trk        = op.trk;
              trk_alloc.kind       = op.full ? TrkItoMWr : TrkWrInv;
              trk_alloc.pull_valid = 1'b1;
            end
          end else if (own_replay) begin
            if (!(|pend_vec) || ((op.kind != OpRead) &&
                                 (hit_state != MesiE) && (hit_state != MesiM))) begin
              outcome.outcome = OutError;
            end else if (!hit_in_groups) begin
              outcome.retry_both_groups = 1'b1;
            end else begin
              outcome.outcome   = OutDone;
              plru_we           = 1'b1;
              pend_new[hit_way] = !trk_member.last;
              if (op.kind != OpRead) begin
                state_new[hit_way] = MesiM;
              end
              data_plan.valid = 1'b1;
              data_plan.way   = hit_way;
              unique case (op.kind)
                OpRead:   data_plan.kind = DataReadPort;
                OpAtomic: data_plan.kind = DataAtomic;
                default:  data_plan.kind = op.full ? DataWriteFull : DataWriteRmw;
              endcase
              rmw_busy = (op.kind == OpAtomic) || ((op.kind == OpWrite) && !op.full);
            end
          end else if (other_trk && merge_ok && !kept_read) begin
            // A kept read parks on the tracker of its line instead, so that
            // its hit after the release clears the kept bit
            outcome.outcome = OutOwned;
            outcome.trk     = trk_lookup.trk;
            outcome.miss    = 1'b1;
            perf.miss       = 1'b1;
            trk_merge.valid = 1'b1;
          end else if (other_trk) begin
            outcome.outcome = OutParkTrk;
            outcome.trk     = trk_lookup.trk;
          end else if (evict_lookup.hit) begin
            outcome.outcome = OutParkEvict;
            outcome.evict   = evict_lookup.evict;
          end else if (op.replay && (op.kind == OpRead) && (|pend_vec)) begin
            // The read primary of a tracker released ahead of its replay for a
            // waiting snoop finds the line kept pending for it and clears the
            // bit. A snoop that left the line I sends the read back as new.
            if (!way_valid[hit_way]) begin
              pend_new[hit_way] = 1'b0;
            end else if (!hit_in_groups) begin
              outcome.retry_both_groups = 1'b1;
            end else begin
              outcome.outcome   = OutDone;
              plru_we           = 1'b1;
              pend_new[hit_way] = 1'b0;
              data_plan.valid   = 1'b1;
              data_plan.kind    = DataReadPort;
              data_plan.way     = hit_way;
            end
          end else if (|pend_vec) begin
            outcome.outcome = OutParkSet;
          end else if ((|line_vec) &&
                       ((op.kind == OpRead) || (hit_state == MesiE) || (hit_state == MesiM))) begin
            // hit
            if (!hit_in_groups) begin
              outcome.retry_both_groups = 1'b1;
            end else begin
              outcome.outcome = OutDone;
              outcome.hit     = !op.replay;
              perf.hit        = !op.replay;
              plru_we         = 1'b1;
              data_plan.valid = 1'b1;
              data_plan.way   = hit_way;
              unique case (op.kind)
                OpRead:   data_plan.kind = DataReadPort;
                OpAtomic: data_plan.kind = DataAtomic;
                default:  data_plan.kind = op.full ? DataWriteFull : DataWriteRmw;
              endcase
              if (op.kind != OpRead) begin
                state_new[hit_way] = MesiM;
              end
              rmw_busy = (op.kind == OpAtomic) || ((op.kind == OpWrite) && !op.full);
            end
          end else if ((op.kind == OpAtomic) && (cfg.way_mask == '0)) begin
            // no way to install the line in, so the atomic fails at once
            outcome.outcome = OutError;
          end else if ((op.kind == OpAtomic) && cfg.no_alloc) begin
            outcome.outcome = OutParkFlush;
          end else if ((|line_vec) && allocating) begin
            // upgrade from S
            if (trk_ok) begin
              outcome.outcome     = OutOwned;
              outcome.trk         = trk_offer.trk;
              outcome.miss        = 1'b1;
              perf.miss           = 1'b1;
              trk_alloc.valid     = 1'b1;
              trk_alloc.kind      = (op.kind == OpWrite && op.full) ? TrkRdOwnNoData : TrkRdOwn;
              trk_alloc.way       = hit_way;
              trk_alloc.cacheable = 1'b1;
              trk_alloc.upgrade   = 1'b1;
              pend_new[hit_way]   = 1'b1;
            end
          end else if (allocating && !curr_read && !bypass_write) begin
            // cacheable miss
            if (!victim_found) begin
              outcome.outcome = OutParkSet;
            end else if (!victim_in_groups) begin
              outcome.retry_both_groups = 1'b1;
            end else begin
              if (victim_dirty) begin
                data_plan.valid        = 1'b1;
                data_plan.kind         = DataVictim;
                data_plan.way          = victim_way;
                data_plan.addr         = way_addr[victim_way];
                data_plan.evict        = evict_offer.evict;
                data_plan.victim       = 1'b1;
                data_plan.victim_evict = evict_offer.evict;
                need_evict             = 1'b1;
                need_trk               = 1'b1;
              end
              if (victim_dirty && !evict_ok) begin
                outcome.outcome = OutParkEvict;
              end else if (trk_ok) begin
                outcome.outcome     = OutOwned;
                outcome.trk         = trk_offer.trk;
                outcome.miss        = 1'b1;
                perf.miss           = 1'b1;
                perf.evict          = victim_dirty;
                trk_alloc.valid     = 1'b1;
                trk_alloc.way       = victim_way;
                trk_alloc.cacheable = 1'b1;
                unique case (op.kind)
                  OpRead:  trk_alloc.kind = cfg.read_any ? TrkRdAny : TrkRdShared;
                  OpWrite: trk_alloc.kind = op.full ? TrkRdOwnNoData : TrkRdOwn;
                  default: trk_alloc.kind = TrkRdOwn;
                endcase
                tag_we                = 1'b1;
                tag_way               = victim_way;
                state_new[victim_way] = MesiI;
                pend_new[victim_way]  = 1'b1;
                plru_we               = 1'b1;
                plru_new              = plru_touch(plru, victim_way);
                if (victim_dirty) begin
                  evict_alloc.valid = 1'b1;
                  evict_alloc.evict = evict_offer.evict;
                  evict_alloc.addr  = way_addr[victim_way];
                  evict_alloc.state = victim_state;
                  evict_alloc.part  = way_owner[victim_way];
                end
              end
            end
          end else if (op.kind == OpRead) begin
            // Non-allocating read, or the oldest read of a port past a set
            // whose kept lines may wait on that port's return slots
            if (trk_ok) begin
              outcome.outcome = OutOwned;
              outcome.trk     = trk_offer.trk;
              outcome.miss    = 1'b1;
              perf.miss       = 1'b1;
              trk_alloc.valid = 1'b1;
              trk_alloc.kind  = TrkRdCurr;
            end
          end else begin
            // Non-allocating write, an S copy is dropped first. An allocating
            // write goes the same way rather than wait for kept lines.
            data_plan.valid = 1'b1;
            data_plan.kind  = DataPull;
            data_plan.pull  = pull_offer.pull;
            need_pull       = 1'b1;
            need_trk        = 1'b1;
            if (!pull_ok) begin
              outcome.outcome = OutParkEvict;
            end else if (trk_ok) begin
              outcome.outcome      = OutOwned;
              outcome.trk          = trk_offer.trk;
              outcome.miss         = 1'b1;
              perf.miss            = 1'b1;
              trk_alloc.valid      = 1'b1;
              trk_alloc.kind       = !op.full ? TrkWrInv : (cfg.write_cur ? TrkWrCur : TrkItoMWr);
              trk_alloc.pull_valid = 1'b1;
              if (|line_vec) begin
                state_new[hit_way] = MesiI;
              end
            end
          end
          outcome.credit_return = op.credit && !trk_alloc.valid;
        end

        // ---------------------------------------------------------------------
        // Snoop
        // ---------------------------------------------------------------------
        OpSnoop: begin
          if (trk_lookup.hit && go_cacheable) begin
            outcome.outcome = OutParkTrk;
            outcome.trk     = trk_lookup.trk;
          end else if (go_lost) begin
            // Answered as I, with the S copy of an upgrade dropped now rather
            // than at the fill, because the host counts the line gone after
            // GO-I or GO-Err
            outcome.outcome = OutSnoopDone;
            if (|pend_vec) begin
              state_new[hit_way] = MesiI;
            end
          end else if (evict_lookup.hit) begin
            outcome.outcome = OutSnoopDone;
            if (!evict_lookup.go_seen) begin
              prior                  = evict_lookup.state;
              final_state            = snoop_final(op.snp_opcode, prior);
              outcome.fwd_data       = (prior == MesiM) && !evict_lookup.fwd_done;
              evict_snoop.valid      = 1'b1;
              evict_snoop.evict      = evict_lookup.evict;
              evict_snoop.uqid       = op.uqid;
              evict_snoop.fwd        = outcome.fwd_data;
              evict_snoop.invalidate = (final_state == MesiI);
              evict_snoop.shared     = (final_state == MesiS);
            end
          end else begin
            outcome.outcome = OutSnoopDone;
            if (|(way_match & (way_valid | way_pend))) begin
              prior              = hit_state;
              final_state        = snoop_final(op.snp_opcode, prior);
              outcome.fwd_data   = (prior == MesiM);
              state_new[hit_way] = final_state;
              perf.snoop         = 1'b1;
              if (prior == MesiM) begin
                data_plan.valid = 1'b1;
                data_plan.kind  = DataSnoop;
                data_plan.way   = hit_way;
              end
            end
          end
          outcome.prior_state = prior;
          outcome.final_state = final_state;
        end

        // ---------------------------------------------------------------------
        // Flush by set and way, or by address
        // ---------------------------------------------------------------------
        OpFlushWay, OpFlushAddr: begin
          outcome.outcome = OutDone;
          if ((op.kind == OpFlushAddr) && trk_lookup.hit) begin
            outcome.outcome = OutParkTrk;
            outcome.trk     = trk_lookup.trk;
          end else if ((op.kind == OpFlushAddr) ? |pend_vec : way_pend[op.flush_way]) begin
            outcome.outcome = OutParkSet;
          end else if ((op.kind == OpFlushAddr) ? |line_vec :
                       (way_valid[op.flush_way] &&
                        (op.alloc || way_owner[op.flush_way] == op.part))) begin
            if (way_busy[flush_way]) begin
              outcome.outcome = OutParkSet;
            end else if (way_state[flush_way] == MesiS) begin
              state_new[flush_way] = MesiI;
            end else begin
              data_plan.valid        = 1'b1;
              data_plan.kind         = DataVictim;
              data_plan.way          = flush_way;
              data_plan.addr         = way_addr[flush_way];
              data_plan.part         = way_owner[flush_way];
              data_plan.evict        = evict_offer.evict;
              data_plan.victim       = 1'b1;
              data_plan.victim_evict = evict_offer.evict;
              need_evict             = 1'b1;
              if (!evict_ok) begin
                outcome.outcome = OutParkEvict;
              end else begin
                state_new[flush_way] = MesiI;
                perf.evict           = 1'b1;
                evict_alloc.valid    = 1'b1;
                evict_alloc.evict    = evict_offer.evict;
                evict_alloc.addr     = way_addr[flush_way];
                evict_alloc.state    = way_state[flush_way];
                evict_alloc.part     = way_owner[flush_way];
                evict_alloc.flush    = 1'b1;
              end
            end
          end
        end

        // ---------------------------------------------------------------------
        // CLFlush and CacheFlushed trackers
        // ---------------------------------------------------------------------
        OpClFlush, OpCacheFlush: begin
          if ((op.kind == OpClFlush) && (|(way_match & (way_valid | way_pend)))) begin
            outcome.outcome = OutParkSet;
          end else if ((op.kind == OpClFlush) && trk_lookup.hit) begin
            outcome.outcome = OutParkTrk;
            outcome.trk     = trk_lookup.trk;
          end else if ((op.kind == OpClFlush) && evict_lookup.hit) begin
            outcome.outcome = OutParkEvict;
            outcome.evict   = evict_lookup.evict;
          end else if (trk_offer.valid) begin
            outcome.outcome = OutOwned;
            outcome.trk     = trk_offer.trk;
            trk_alloc.valid = 1'b1;
            trk_alloc.kind  = (op.kind == OpClFlush) ? TrkClFlush : TrkCacheFlush;
          end
        end

        default: outcome.outcome = OutError;
      endcase
    end

    // A read served from the array releases the way kept for it
    if (data_plan.kind == DataReadPort) begin
      kept_new = way_kept & ~kept_read_vec;
    end

    // A line that leaves is no longer kept
    for (int w = 0; w < NumWays; w++) begin
      if (state_new[w] == MesiI) begin
        kept_new[w] = 1'b0;
      end
    end
  end

  // The headroom of the offers selects the planned op last, so an offer input
  // passes no branch of the decision on its way to the data pipeline.
  logic offers_ok;

  assign offers_ok = (!need_evict || evict_ok) && (!need_trk || trk_ok) && (!need_pull || pull_ok);
  assign data_op   = offers_ok ? data_plan : data_default;

endmodule
