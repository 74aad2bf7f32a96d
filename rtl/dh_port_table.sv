// -----------------------------------------------------------------------------
// dh_port_table.sv : outstanding line requests, parking, return slots
// -----------------------------------------------------------------------------
module dh_port_table
  import dh_pkg::*;
  import dh_port_pkg::*;
#(
    parameter int unsigned PortIndex = 0
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           alive,
    // allocation
    output logic           table_room,
    output logic           table_rd_ok,
    output port_slot_t     table_rd_idx,
    output logic           table_rd_keep,
    output logic           table_wr_ok,
    output port_slot_t     table_wr_idx,
    input  logic           rd_alloc_valid,
    input  ent_alloc_t     rd_alloc,
    input  logic           wr_alloc_valid,
    input  ent_alloc_t     wr_alloc,
    input  logic           wr_alloc_want,
    input  wr_finish_t     wr_finish,
    input  burst_lines_t   rd_lines_new,
    input  burst_lines_t   wr_lines_new,
    // presentation
    output logic           port_arb_req_valid,
    output port_req_t      port_arb_req,
    input  logic           arb_port_req_ready,
    output logic           ram_re,
    output port_slot_t     ram_raddr,
    // pipeline
    input  outcome_t       tag_outcome_t3     [NumBanks],
    input  logic           data_cpl_valid,
    // Completions are matched by slot, and any eviction release wakes
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_cpl_t      data_cpl,
    input  port_cpl_t      mshr_port_cpl,
    output logic           port_mshr_cpl_ready,
    input  trk_wake_t      mshr_port_wake,
    input  merge_wake_t    mshr_port_merge_wake,
    output merge_back_t    port_mshr_back,
    input  trk_release_t   mshr_rel_trk       [NumBanks],
    input  evict_release_t evict_rel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           csr_port_flush_done,
    // responses
    input  logic           r_take,
    output r_start_t       r_start,
    input  logic           r_done_valid,
    input  port_slot_t     r_done_idx,
    input  logic           b_take,
    output b_start_t       b_start,
    output logic           slot_data_we,
    output ret_slot_t      slot_data_idx,
    output logic           slot_mshr_we,
    output ret_slot_t      slot_mshr_idx,
    output logic           port_arb_idle
);

  localparam int unsigned Entries = PortOutstanding;
  localparam port_idx_t PortId = port_idx_t'(PortIndex);

  typedef logic [PortReturnSlots-1:0] slot_vec_t;


  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic port_slot_t entry_encode(entry_vec_t onehot);
    port_slot_t idx;
    idx = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (onehot[e]) begin
        idx |= port_slot_t'(e);
      end
    end
    return idx;
  endfunction

  function automatic port_slot_t entry_lowest(entry_vec_t vec);
    port_slot_t idx;
    idx = '0;
    for (int e = int'(Entries) - 1; e >= 0; e--) begin
      if (vec[e]) begin
        idx = port_slot_t'(e);
      end
    end
    return idx;
  endfunction

  function automatic port_slot_t entry_highest(entry_vec_t vec);
    port_slot_t idx;
    idx = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (vec[e]) begin
        idx = port_slot_t'(e);
      end
    end
    return idx;
  endfunction

  function automatic ret_slot_t slot_lowest(slot_vec_t vec);
    ret_slot_t idx;
    idx = '0;
    for (int s = int'(PortReturnSlots) - 1; s >= 0; s--) begin
      if (vec[s]) begin
        idx = ret_slot_t'(s);
      end
    end
    return idx;
  endfunction

  function automatic ret_slot_t slot_highest(slot_vec_t vec);
    ret_slot_t idx;
    idx = '0;
    for (int unsigned s = 0; s < PortReturnSlots; s++) begin
      if (vec[s]) begin
        idx = ret_slot_t'(s);
      end
    end
    return idx;
  endfunction

  function automatic held_count_t entry_count(entry_vec_t vec);
    held_count_t sum[Entries];
    for (int unsigned e = 0; e < Entries; e++) begin
      sum[e] = held_count_t'(vec[e]);
    end
    for (int unsigned width = Entries / 2; width > 0; width = width / 2) begin
      for (int unsigned e = 0; e < width; e++) begin
        sum[e] = sum[2*e] + sum[2*e+1];
      end
    end
    return sum[0];
  endfunction

  function automatic logic slot_two(slot_vec_t vec);
    return (vec & (vec - slot_vec_t'(1))) != '0;
  endfunction

  function automatic logic slot_three(slot_vec_t vec);
    slot_vec_t rest;
    rest = vec & (vec - slot_vec_t'(1));
    return (rest & (rest - slot_vec_t'(1))) != '0;
  endfunction

  function automatic entry_t new_entry(ent_alloc_t alloc_req);
    entry_t ent;
    ent            = '0;
    ent.kind       = alloc_req.kind;
    ent.line_req   = alloc_req.line_req;
    ent.addr       = alloc_req.addr;
    ent.alloc      = alloc_req.alloc;
    ent.amo        = alloc_req.amo;
    ent.uses_r     = alloc_req.uses_r;
    ent.uses_b     = alloc_req.uses_b;
    ent.follower   = alloc_req.follower;
    ent.needs_slot = alloc_req.needs_slot;
    ent.resp       = alloc_req.resp;
    ent.seg        = alloc_req.seg;
    ent.head_idx   = alloc_req.head_idx;
    ent.split_done = 1'b0;
    ent.keep_slot  = alloc_req.keep_slot;
    ent.rejoin     = alloc_req.slot_wait;
    ent.slot_wait  = alloc_req.slot_wait;
    return ent;
  endfunction


  // ===========================================================================
  // State
  // ===========================================================================
  entry_t           ent_q           [Entries];
  entry_t           ent_d           [Entries];
  entry_vec_t       older_q         [Entries];
  entry_vec_t       older_d         [Entries];
  slot_vec_t        slot_free_q;
  slot_vec_t        slot_free_d;
  logic             pres_valid_q;
  port_slot_t       pres_idx_q;
  port_req_t        pres_req_q;
  logic             wr_starve_q;
  logic       [2:0] tick_q;
  logic             idle_q;
  held_count_t      held_q;

  // ===========================================================================
  // Entry summaries
  // ===========================================================================
  entry_vec_t       valid_vec;
  entry_vec_t       line_busy_vec;
  entry_vec_t       r_live_vec;
  entry_vec_t       b_live_vec;
  entry_vec_t       slot_need_vec;
  entry_vec_t       slot_owed_vec;
  entry_vec_t       head_vec;
  entry_vec_t       follower_of_vec;
  entry_vec_t       keep_vec;
  entry_vec_t       stuck_vec;
  entry_vec_t       slot_take_vec;
  entry_vec_t       slot_give_vec;
  logic             head_wait;
  logic             slot_stuck;
  logic             keep_owed;
  logic             head_needs;

  always_comb begin
    follower_of_vec = '0;
    slot_give_vec   = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      valid_vec[e] = (ent_q[e].state != EntIdle);
      line_busy_vec[e] = ent_q[e].line_req && (ent_q[e].state inside {EntFill, EntWait,
          EntPresent, EntIssued, EntParkTrk, EntParkEvict, EntParkSet, EntParkCredit, EntOwned});
      r_live_vec[e] = valid_vec[e] && ent_q[e].uses_r && !ent_q[e].r_sent;
      b_live_vec[e] = valid_vec[e] && ent_q[e].uses_b && !ent_q[e].b_sent;
      slot_need_vec[e] = ent_q[e].needs_slot && !ent_q[e].has_slot;
      if (valid_vec[e] && ent_q[e].follower) begin
        follower_of_vec[ent_q[e].head_idx] = 1'b1;
      end
      keep_vec[e] = valid_vec[e] && ent_q[e].keep_slot;
      stuck_vec[e] = valid_vec[e] && (ent_q[e].keep_slot || ent_q[e].rejoin);

      // Return slot handed from a sent first line to its wrapped beats
      slot_take_vec[e] = valid_vec[e] && ent_q[e].slot_wait && ent_q[ent_q[e].head_idx].r_sent;
      if (slot_take_vec[e]) begin
        slot_give_vec[ent_q[e].head_idx] = 1'b1;
      end
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      slot_owed_vec[e] = r_live_vec[e] && ent_q[e].needs_slot;
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      head_vec[e] = slot_owed_vec[e] && !(|(slot_owed_vec & older_q[e]));
    end
  end

  // The oldest line still owed on R through a return slot keeps one slot in
  // reserve. Older R segments that need no slot do not lift the reserve.
  // A slot kept for wrapped beats is freed only after the later lines of its
  // burst, so from the first line's allocation until the wrapped beats leave,
  // the reserve stays even when the oldest line has its slot.
  assign head_wait  = |(head_vec & slot_need_vec);
  assign slot_stuck = |stuck_vec;
  assign head_needs = head_wait || slot_stuck;

  // A first line that is still to take the slot it keeps needs a second reserve,
  // one for itself and one for the line after it in R order
  assign keep_owed = |(keep_vec & slot_need_vec);

  // ===========================================================================
  // Allocation
  // ===========================================================================
  port_slot_t rd_idx;
  port_slot_t wr_idx;
  logic       free_any;
  logic       free_two;
  entry_vec_t rd_new_vec;
  entry_vec_t wr_new_vec;

  assign rd_idx        = entry_lowest(~valid_vec);
  assign wr_idx        = entry_highest(~valid_vec);
  assign free_any      = !(&valid_vec);
  assign free_two      = free_any && (rd_idx != wr_idx);
  assign table_rd_ok   = alive && free_any && !wr_starve_q;
  assign table_rd_idx  = rd_idx;
  assign table_rd_keep = |keep_vec;
  // A write takes the last free entry only in the cycle after it was refused,
  // when reads are held off
  assign table_wr_ok   = alive && (free_two || (free_any && wr_starve_q));
  assign table_wr_idx  = wr_idx;
  assign rd_new_vec    = rd_alloc_valid ? entry_vec_t'(1) << rd_idx : '0;
  assign wr_new_vec    = wr_alloc_valid ? entry_vec_t'(1) << wr_idx : '0;

  // ===========================================================================
  // Pipeline events
  // ===========================================================================
  logic       [NumBanks-1:0] outcome_mine;
  entry_vec_t                outcome_hit;
  outcome_e                  outcome_kind [Entries];
  trk_idx_t                  outcome_trk  [Entries];
  logic       [ Entries-1:0] outcome_both;
  entry_vec_t                wake_hit;
  entry_vec_t                merge_hit;
  entry_vec_t                data_hit;
  logic                      mshr_mine;
  port_slot_t                mshr_idx;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      outcome_mine[b] = tag_outcome_t3[b].valid && (tag_outcome_t3[b].src == SrcPort) &&
                        (tag_outcome_t3[b].port == PortId);
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      logic [BankWidth-1:0] bank;
      bank = ent_q[e].addr[BankWidth-1:0];
      outcome_hit[e]  = outcome_mine[bank] && (tag_outcome_t3[bank].slot == port_slot_t'(e)) &&
                        (ent_q[e].state == EntIssued);
      outcome_kind[e] = tag_outcome_t3[bank].outcome;
      outcome_trk[e] = tag_outcome_t3[bank].trk;
      outcome_both[e] = tag_outcome_t3[bank].retry_both_groups;
      wake_hit[e]     = mshr_port_wake.valid && (mshr_port_wake.port == PortId) &&
                        (mshr_port_wake.slot == port_slot_t'(e));
      merge_hit[e]    = mshr_port_merge_wake.valid && mshr_port_merge_wake.ports[PortId] &&
                        (ent_q[e].state == EntOwned) &&
                        (ent_q[e].park_trk == mshr_port_merge_wake.trk);
      data_hit[e]     = data_cpl_valid && (data_cpl.slot == port_slot_t'(e)) &&
                        (ent_q[e].state == EntDone);
    end
  end

  assign mshr_mine = mshr_port_cpl.valid && (mshr_port_cpl.port == PortId);
  assign mshr_idx  = mshr_port_cpl.slot;

  function automatic logic release_of(trk_idx_t trk);
    logic hit;
    hit = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      hit |= mshr_rel_trk[b].valid && (mshr_rel_trk[b].trk == trk);
    end
    return hit;
  endfunction

  // ===========================================================================
  // Presentation pick
  // ===========================================================================
  slot_vec_t  slot_free;
  logic       slot_any;
  logic       slot_pair;
  logic       slot_triple;
  ret_slot_t  slot_low;
  entry_vec_t eligible_vec;
  entry_vec_t replay_vec;
  entry_vec_t cand_vec;
  entry_vec_t pick_vec;
  logic       accept;
  logic       withdraw;
  logic       pres_load;
  logic       pick_any;
  port_slot_t pick_idx;
  logic       pick_take;
  logic       new_grant;
  logic       new_hold;
  logic       pick_new;

  assign slot_free = slot_free_q;
  assign slot_any  = |slot_free;
  assign slot_pair = slot_two(slot_free);
  assign slot_triple = slot_three(slot_free);
  assign slot_low  = slot_lowest(slot_free);

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      eligible_vec[e] = (ent_q[e].state == EntWait) && !ent_q[e].line_wait &&
                        (!slot_need_vec[e] || (slot_any && (head_vec[e] ||
                        ((!head_needs || slot_pair) && (!keep_owed || slot_triple)))));
      replay_vec[e] = eligible_vec[e] && ent_q[e].replay;
    end
    cand_vec = (|replay_vec) ? replay_vec : eligible_vec;
    for (int unsigned e = 0; e < Entries; e++) begin
      pick_vec[e] = cand_vec[e] && !(|(cand_vec & older_q[e]));
    end
  end

  // A held non-replay request gives way to a replay, because the tracker
  // waiting for that replay may hold the credit the held request needs.
  assign accept = pres_valid_q && arb_port_req_ready;
  assign withdraw = pres_valid_q && !arb_port_req_ready && !pres_req_q.replay && (|replay_vec);
  assign pres_load = !pres_valid_q || arb_port_req_ready || withdraw;
  assign pick_any = pres_load && (|cand_vec);
  assign pick_idx = entry_encode(pick_vec);
  assign pick_take = pick_any && slot_need_vec[pick_idx];
  // A new read bypasses only when no completion or merge wake of this port
  // takes a slot this cycle. The slot grants then never wait on the
  // same-line compare of the AR address.
  assign new_grant = slot_any && (!head_needs || slot_pair) && (!keep_owed || slot_triple) &&
                     !mshr_mine &&
                     !(mshr_port_merge_wake.valid && mshr_port_merge_wake.ports[PortId]);
  assign pick_new  = pres_load && !(|cand_vec) && rd_alloc_valid && rd_alloc.line_req &&
                     !new_hold && new_grant;

  assign ram_re = pick_any;
  assign ram_raddr = pick_idx;

  // ===========================================================================
  // Completion from dh_mshr
  // ===========================================================================
  slot_vec_t slot_after_pick;
  logic      head_needs_after;
  logic      mshr_needs;
  logic      mshr_grant;
  logic      mshr_accept;
  logic      mshr_take;
  ret_slot_t mshr_slot;

  assign slot_after_pick  = slot_free & ~((pick_take ? slot_vec_t'(1) : '0) << slot_low);
  assign head_needs_after = slot_stuck || (head_wait && !(pick_take && head_vec[pick_idx]));
  assign mshr_needs = slot_need_vec[mshr_idx];
  assign mshr_grant = (|slot_after_pick) && (head_vec[mshr_idx] ||
                      ((!head_needs_after || slot_two(slot_after_pick)) &&
                       (!keep_owed || slot_three(slot_after_pick))));
  assign port_mshr_cpl_ready = !mshr_needs || mshr_grant;
  assign mshr_accept = mshr_mine && port_mshr_cpl_ready && (ent_q[mshr_idx].state == EntOwned);
  assign mshr_take = mshr_accept && mshr_needs;
  assign mshr_slot = slot_highest(slot_after_pick);

  // ===========================================================================
  // Merge wake
  // ===========================================================================
  // A woken read takes its return slot now. Without one it goes back as a new
  // request, so that no tracker waits on the engine's R channel.
  slot_vec_t  slot_after_mshr;
  logic       head_needs_mshr;
  logic       merge_any;
  port_slot_t merge_idx;
  logic       merge_needs;
  logic       merge_grant;
  logic       merge_take;
  logic       merge_back;
  ret_slot_t  merge_slot;

  assign slot_after_mshr = slot_after_pick & ~((mshr_take ? slot_vec_t'(1) : '0) << mshr_slot);
  assign head_needs_mshr = slot_stuck || (head_needs_after && !(mshr_take && head_vec[mshr_idx]));
  assign merge_any = |merge_hit;
  assign merge_idx = entry_encode(merge_hit);
  assign merge_needs = merge_any && !mshr_port_merge_wake.retry && slot_need_vec[merge_idx];
  assign merge_grant = (|slot_after_mshr) && (head_vec[merge_idx] ||
                       ((!head_needs_mshr || slot_two(slot_after_mshr)) &&
                        (!keep_owed || slot_three(slot_after_mshr))));
  assign merge_take = merge_needs && merge_grant;
  assign merge_back = merge_needs && !merge_grant;
  assign merge_slot = slot_lowest(slot_after_mshr);

  // ===========================================================================
  // R and B picks
  // ===========================================================================
  entry_vec_t r_cand_vec;
  entry_vec_t r_data_vec;
  entry_vec_t r_mshr_vec;
  entry_vec_t r_pick_vec;
  port_slot_t r_idx;
  entry_vec_t b_cand_vec;
  entry_vec_t b_pick_vec;
  port_slot_t b_idx;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      logic r_open;
      r_open = ent_q[e].uses_r && !ent_q[e].r_sent && !ent_q[e].r_wait && !ent_q[e].slot_wait;
      r_data_vec[e] = r_open && data_hit[e];
      r_mshr_vec[e] = r_open && mshr_accept && (mshr_idx == port_slot_t'(e));
      r_cand_vec[e] = r_open && ((ent_q[e].state == EntComplete) || r_data_vec[e] || r_mshr_vec[e]);
      b_cand_vec[e] = (ent_q[e].state == EntComplete) && ent_q[e].uses_b && !ent_q[e].b_sent &&
                      !ent_q[e].b_wait && ent_q[e].split_done && !follower_of_vec[e];
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      r_pick_vec[e] = r_take && r_cand_vec[e] && !(|(r_cand_vec & older_q[e]));
      b_pick_vec[e] = b_take && b_cand_vec[e] && !(|(b_cand_vec & older_q[e]));
    end
  end

  assign r_idx = entry_encode(r_pick_vec);
  assign b_idx = entry_encode(b_pick_vec);

  always_comb begin
    r_start       = '0;
    r_start.valid = |r_pick_vec;
    r_start.idx   = r_idx;
    r_start.seg   = ent_q[r_idx].seg;
    r_start.slot  = ent_q[r_idx].slot;
    r_start.resp  = ent_q[r_idx].resp;
    if (r_data_vec[r_idx]) begin
      r_start.src  = RSrcData;
      r_start.resp = resp_merge(ent_q[r_idx].resp, data_cpl.resp);
    end else if (r_mshr_vec[r_idx]) begin
      r_start.src  = RSrcMshr;
      r_start.resp = resp_merge(ent_q[r_idx].resp, mshr_port_cpl.resp);
      if (mshr_take) begin
        r_start.slot = mshr_slot;
      end
    end else if (ent_q[r_idx].has_slot) begin
      r_start.src = RSrcSlot;
    end else begin
      r_start.src = RSrcZero;
    end
  end

  always_comb begin
    b_start       = '0;
    b_start.valid = |b_pick_vec;
    b_start.id    = ent_q[b_idx].seg.id;
    b_start.resp  = ent_q[b_idx].resp;
  end

  // Completion data into the return slots
  assign slot_data_we  = data_cpl_valid && (ent_q[data_cpl.slot].state == EntDone) &&
                         ent_q[data_cpl.slot].has_slot;
  assign slot_data_idx = ent_q[data_cpl.slot].slot;
  assign slot_mshr_we = mshr_accept && ent_q[mshr_idx].needs_slot;
  assign slot_mshr_idx = mshr_take ? mshr_slot : ent_q[mshr_idx].slot;

  // ===========================================================================
  // Ordering links of new entries
  // ===========================================================================
  entry_vec_t line_done_vec;
  entry_vec_t outcome_done_vec;
  entry_vec_t r_leave_vec;
  entry_vec_t b_leave_vec;
  entry_vec_t free_vec;
  entry_vec_t fold_vec;
  entry_vec_t rd_line_match;
  entry_vec_t wr_line_match;
  entry_vec_t rd_r_match;
  entry_vec_t wr_r_match;
  entry_vec_t wr_b_match;
  logic       same_line;
  logic       new_wait;
  logic       same_read_id;
  logic       wr_line_wait;
  logic       wr_r_wait;
  logic       wr_b_wait;
  logic       rd_r_wait;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      outcome_done_vec[e] = outcome_hit[e] && !(outcome_kind[e] inside {OutOwned, OutParkTrk,
          OutParkEvict, OutParkSet, OutParkCredit, OutParkSlot, OutRetry});
      line_done_vec[e] = outcome_done_vec[e] || (mshr_accept && (mshr_idx == port_slot_t'(e)));
      free_vec[e] = (ent_q[e].state == EntComplete) && (!ent_q[e].uses_r || ent_q[e].r_sent) &&
                    (!ent_q[e].uses_b || ent_q[e].b_sent) && !ent_q[e].keep_slot;
      rd_line_match[e] = rd_alloc.line_req && line_busy_vec[e] && ent_q[e].line_tail &&
                         (ent_q[e].addr == rd_alloc.addr);
      wr_line_match[e] = wr_alloc.line_req && line_busy_vec[e] && ent_q[e].line_tail &&
                         (ent_q[e].addr == wr_alloc.addr);
      rd_r_match[e] = r_live_vec[e] && ent_q[e].r_tail && (ent_q[e].seg.id == rd_alloc.seg.id);
      wr_r_match[e] = wr_alloc.uses_r && r_live_vec[e] && ent_q[e].r_tail &&
                      (ent_q[e].seg.id == wr_alloc.seg.id);
      wr_b_match[e] = wr_alloc.uses_b && b_live_vec[e] && ent_q[e].b_tail &&
                      (ent_q[e].seg.id == wr_alloc.seg.id);
    end
    fold_vec = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (free_vec[e] && ent_q[e].follower && ent_q[e].resp[1]) begin
        fold_vec[ent_q[e].head_idx] = 1'b1;
      end
    end
  end

  assign r_leave_vec = r_done_valid ? entry_vec_t'(1) << r_done_idx : '0;
  assign b_leave_vec = b_pick_vec;
  assign same_line = rd_alloc_valid && wr_alloc_valid && rd_alloc.line_req && wr_alloc.line_req &&
                        (rd_alloc.addr == wr_alloc.addr);
  assign same_read_id = rd_alloc_valid && wr_alloc_valid && wr_alloc.uses_r && (rd_alloc.seg.id == wr_alloc.seg.id);
  assign new_wait = |(rd_line_match & ~line_done_vec);
  assign new_hold = |(rd_line_match & ~outcome_done_vec);
  assign rd_r_wait = |(rd_r_match & ~r_leave_vec);
  assign wr_line_wait = same_line || (|(wr_line_match & ~line_done_vec));
  assign wr_r_wait = same_read_id || (|(wr_r_match & ~r_leave_vec));
  assign wr_b_wait = |(wr_b_match & ~b_leave_vec);

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  // An accepted burst counts every entry it will take, so the port is full at
  // 32 line requests even while their W beats or later lines are still to come.
  held_count_t held_d;

  assign held_d     = held_q + held_count_t'(rd_lines_new) + held_count_t'(wr_lines_new) -
                      entry_count(free_vec);
  assign table_room = alive && (held_q < held_count_t'(Entries));

  // ===========================================================================
  // Entry next state
  // ===========================================================================
  slot_vec_t slot_release;

  always_comb begin
    slot_release = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      entry_t cur;
      entry_t nxt;
      logic   drop_slot;
      cur       = ent_q[e];
      nxt       = cur;
      drop_slot = 1'b0;

      if (rd_new_vec[e]) begin
        // New read segment
        nxt            = new_entry(rd_alloc);
        nxt.state      = rd_alloc.line_req ? (pick_new ? EntPresent : EntWait) : EntComplete;
        nxt.has_slot   = pick_new;
        nxt.slot       = slot_low;
        nxt.line_pred  = entry_encode(rd_line_match);
        nxt.line_wait  = new_wait;
        nxt.line_tail  = rd_alloc.line_req && !same_line;
        nxt.r_pred     = entry_encode(rd_r_match);
        nxt.r_wait     = rd_r_wait;
        nxt.r_tail     = !same_read_id;
        nxt.head_idx   = rd_alloc.slot_wait ? rd_alloc.head_idx : port_slot_t'(e);
        nxt.split_done = 1'b1;
      end else if (wr_new_vec[e]) begin
        // New write segment
        nxt           = new_entry(wr_alloc);
        nxt.state     = EntFill;
        nxt.line_pred = same_line ? rd_idx : entry_encode(wr_line_match);
        nxt.line_wait = wr_line_wait;
        nxt.line_tail = wr_alloc.line_req;
        nxt.r_pred    = same_read_id ? rd_idx : entry_encode(wr_r_match);
        nxt.r_wait    = wr_r_wait;
        nxt.r_tail    = wr_alloc.uses_r;
        nxt.b_pred    = entry_encode(wr_b_match);
        nxt.b_wait    = wr_b_wait;
        nxt.b_tail    = wr_alloc.uses_b;
      end else if (cur.state != EntIdle) begin
        // Order links
        if (line_done_vec[cur.line_pred]) begin
          nxt.line_wait = 1'b0;
        end
        if (r_leave_vec[cur.r_pred]) begin
          nxt.r_wait = 1'b0;
        end
        if (b_leave_vec[cur.b_pred]) begin
          nxt.b_wait = 1'b0;
        end
        if ((rd_alloc_valid && rd_line_match[e]) || (wr_alloc_valid && wr_line_match[e])) begin
          nxt.line_tail = 1'b0;
        end
        if ((rd_alloc_valid && rd_r_match[e]) || (wr_alloc_valid && wr_r_match[e])) begin
          nxt.r_tail = 1'b0;
        end
        if (wr_alloc_valid && wr_b_match[e]) begin
          nxt.b_tail = 1'b0;
        end

        // Presentation
        if (accept && (pres_idx_q == port_slot_t'(e))) begin
          nxt.state = EntIssued;
        end
        if (withdraw && (pres_idx_q == port_slot_t'(e))) begin
          nxt.state = EntWait;
        end
        if (pick_any && pick_vec[e]) begin
          nxt.state = EntPresent;
          if (pick_take) begin
            nxt.has_slot = 1'b1;
            nxt.slot     = slot_low;
          end
        end

        // Outcome
        if (outcome_hit[e]) begin
          case (outcome_kind[e])
            OutDone: nxt.state = EntDone;
            OutOwned: begin
              nxt.state    = EntOwned;
              nxt.park_trk = outcome_trk[e];
              drop_slot    = (cur.kind == OpRead);
              if (wake_hit[e]) begin
                nxt.state  = EntWait;
                nxt.replay = !mshr_port_wake.retry;
                nxt.trk    = mshr_port_wake.retry ? '0 : mshr_port_wake.trk;
              end
            end
            OutParkTrk: begin
              nxt.state    = release_of(outcome_trk[e]) ? EntWait : EntParkTrk;
              nxt.park_trk = outcome_trk[e];
              drop_slot    = (cur.kind == OpRead);
            end
            OutParkEvict: begin
              nxt.state = evict_rel.valid ? EntWait : EntParkEvict;
              drop_slot = (cur.kind == OpRead);
            end
            OutParkSet: begin
              nxt.state     = mshr_rel_trk[cur.addr[BankWidth-1:0]].valid ? EntWait : EntParkSet;
              nxt.park_tick = 1'b0;
              drop_slot     = (cur.kind == OpRead);
            end
            OutParkCredit: begin
              nxt.state = csr_port_flush_done ? EntWait : EntParkCredit;
              drop_slot = (cur.kind == OpRead);
            end
            OutParkSlot: begin
              nxt.state = EntWait;
              drop_slot = (cur.kind == OpRead);
            end
            OutRetry: begin
              nxt.state       = EntWait;
              nxt.both_groups = cur.both_groups || outcome_both[e];
            end
            OutError, OutSnoopDone: begin
              nxt.state = EntComplete;
              nxt.resp  = AxiRespSlvErr;
            end
            default: begin
              nxt.state = EntComplete;
              nxt.resp  = AxiRespSlvErr;
            end
          endcase
          // A read replay that is not served goes back as a new request and
          // takes a credit again, unless it only has to try both way groups.
          if ((cur.kind == OpRead) && !(outcome_kind[e] inside {OutDone, OutOwned}) &&
              !((outcome_kind[e] == OutRetry) && outcome_both[e])) begin
            nxt.replay = 1'b0;
          end
        end

        // Parked and owned requests
        case (cur.state)
          EntParkTrk: begin
            if (release_of(cur.park_trk)) begin
              nxt.state = EntWait;
            end
          end
          EntParkEvict: begin
            if (evict_rel.valid) begin
              nxt.state = EntWait;
            end
          end
          EntParkSet: begin
            if (mshr_rel_trk[cur.addr[BankWidth-1:0]].valid || (cur.park_tick && (&tick_q))) begin
              nxt.state = EntWait;
            end else if (&tick_q) begin
              nxt.park_tick = 1'b1;
            end
          end
          EntParkCredit: begin
            if (csr_port_flush_done) begin
              nxt.state = EntWait;
            end
          end
          EntOwned: begin
            // A merged request still owned at the release of its line goes back
            // as new. The line is compared too, because a queued broadcast can
            // come after the index has been handed out again.
            if (mshr_rel_trk[cur.addr[BankWidth-1:0]].valid &&
                mshr_rel_trk[cur.addr[BankWidth-1:0]].trk == cur.park_trk &&
                mshr_rel_trk[cur.addr[BankWidth-1:0]].addr == cur.addr) begin
              nxt.state  = EntWait;
              nxt.replay = 1'b0;
              nxt.trk    = '0;
            end
            if (wake_hit[e]) begin
              nxt.state  = EntWait;
              nxt.replay = !mshr_port_wake.retry;
              nxt.trk    = mshr_port_wake.retry ? '0 : mshr_port_wake.trk;
            end
            if (merge_hit[e]) begin
              nxt.state  = EntWait;
              nxt.replay = !mshr_port_merge_wake.retry && !merge_back;
              nxt.trk    = nxt.replay ? mshr_port_merge_wake.trk : '0;
              if (merge_take) begin
                nxt.has_slot = 1'b1;
                nxt.slot     = merge_slot;
              end
            end
          end
          EntIdle, EntFill, EntWait, EntPresent, EntIssued, EntDone, EntComplete: ;
          default: ;
        endcase

        // Completions
        if (mshr_accept && (mshr_idx == port_slot_t'(e))) begin
          nxt.state = EntComplete;
          nxt.resp  = resp_merge(cur.resp, mshr_port_cpl.resp);
          if (mshr_take) begin
            nxt.has_slot = 1'b1;
            nxt.slot     = mshr_slot;
          end
        end
        if (data_hit[e]) begin
          nxt.state = EntComplete;
          nxt.resp  = resp_merge(cur.resp, data_cpl.resp);
        end

        // Responses sent
        if (r_leave_vec[e]) begin
          nxt.r_sent = 1'b1;
          drop_slot  = !cur.keep_slot;
        end
        if (slot_take_vec[e]) begin
          nxt.slot_wait = 1'b0;
          nxt.has_slot  = ent_q[cur.head_idx].has_slot;
          nxt.slot      = ent_q[cur.head_idx].slot;
          nxt.resp      = resp_merge(cur.resp, ent_q[cur.head_idx].resp);
        end
        if (slot_give_vec[e]) begin
          nxt.keep_slot = 1'b0;
          nxt.has_slot  = 1'b0;
        end
        if (b_leave_vec[e]) begin
          nxt.b_sent = 1'b1;
        end
        if (fold_vec[e]) begin
          nxt.resp = resp_merge(cur.resp, AxiRespSlvErr);
        end
        if (free_vec[e]) begin
          nxt.state = EntIdle;
        end

        // A line started from a completion this cycle frees the slot it just took
        if (drop_slot && nxt.has_slot) begin
          nxt.has_slot = 1'b0;
          slot_release[nxt.slot] = 1'b1;
        end
      end

      // Write assembly
      if (wr_finish.valid && (wr_finish.idx == port_slot_t'(e))) begin
        nxt.state = nxt.line_req ? EntWait : EntComplete;
        nxt.full  = wr_finish.full;
      end
      if (wr_finish.valid && wr_finish.burst_last && (wr_finish.head_idx == port_slot_t'(e))) begin
        nxt.split_done = 1'b1;
      end

      ent_d[e] = nxt;
    end
  end

  // ===========================================================================
  // Age order
  // ===========================================================================
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      older_d[e] = older_q[e] & ~rd_new_vec & ~wr_new_vec;
      if (rd_new_vec[e]) begin
        older_d[e] = valid_vec;
      end
      if (wr_new_vec[e]) begin
        older_d[e] = valid_vec | rd_new_vec;
      end
    end
  end

  // ===========================================================================
  // Return slots
  // ===========================================================================
  always_comb begin
    slot_free_d = slot_after_mshr;
    if (merge_take) begin
      slot_free_d[merge_slot] = 1'b0;
    end
    if (pick_new) begin
      slot_free_d[slot_low] = 1'b0;
    end
    slot_free_d |= slot_release;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  port_req_t pres_req_d;

  always_comb begin
    pres_req_d = pres_req_q;
    if (pick_any) begin
      pres_req_d             = '0;
      pres_req_d.kind        = ent_q[pick_idx].kind;
      pres_req_d.addr        = ent_q[pick_idx].addr;
      pres_req_d.alloc       = ent_q[pick_idx].alloc;
      pres_req_d.full        = ent_q[pick_idx].full;
      pres_req_d.amo         = ent_q[pick_idx].amo;
      pres_req_d.slot        = pick_idx;
      pres_req_d.replay      = ent_q[pick_idx].replay;
      pres_req_d.trk         = ent_q[pick_idx].trk;
      pres_req_d.both_groups = ent_q[pick_idx].both_groups;
    end else if (pick_new) begin
      pres_req_d       = '0;
      pres_req_d.kind  = OpRead;
      pres_req_d.addr  = rd_alloc.addr;
      pres_req_d.alloc = rd_alloc.alloc;
      pres_req_d.slot  = rd_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        ent_q[e]   <= '0;
        older_q[e] <= '0;
      end
      slot_free_q  <= '1;
      pres_valid_q <= 1'b0;
      pres_idx_q   <= '0;
      pres_req_q   <= '0;
      wr_starve_q  <= 1'b0;
      tick_q       <= '0;
      idle_q       <= 1'b1;
      held_q       <= '0;
      port_mshr_back <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        ent_q[e]   <= ent_d[e];
        older_q[e] <= older_d[e];
      end
      slot_free_q <= slot_free_d;
      if (pres_load) begin
        pres_valid_q <= pick_any || pick_new;
      end
      if (pick_any || pick_new) begin
        pres_idx_q <= pick_any ? pick_idx : rd_idx;
        pres_req_q <= pres_req_d;
      end
      wr_starve_q <= wr_alloc_want;
      port_mshr_back.valid <= merge_back;
      if (merge_back) begin
        port_mshr_back.trk <= mshr_port_merge_wake.trk;
      end
      tick_q      <= tick_q + 3'd1;
      idle_q      <= !(|valid_vec);
      held_q      <= held_d;
    end
  end

  assign port_arb_req_valid = pres_valid_q;
  assign port_arb_req       = pres_req_q;
  assign port_arb_idle      = idle_q;

endmodule
