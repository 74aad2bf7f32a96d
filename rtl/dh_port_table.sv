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
    input  logic           r_line_done,
    input  port_slot_t     r_line_idx,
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


  // ===========================================================================
  // Helpers
  // ===========================================================================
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

  assign mshr_idx = mshr_port_cpl.slot;

  function automatic logic release_of(trk_idx_t trk);
    logic hit;
    hit = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      hit |= mshr_rel_trk[b].valid && (mshr_rel_trk[b].trk == trk);
    end
    return hit;
  endfunction

  // ===========================================================================
  // Scheduler
  // ===========================================================================
  logic       accept;
  logic       withdraw;
  port_slot_t pres_idx_q;
  logic       pick_any;
  entry_vec_t pick_vec;
  logic       pick_take;
  logic       pick_new;
  ret_slot_t  slot_low;
  logic       mshr_accept;
  logic       mshr_take;
  ret_slot_t  mshr_slot;
  logic       merge_take;
  logic       merge_back;
  ret_slot_t  merge_slot;
  entry_vec_t r_leave_vec;
  entry_vec_t b_leave_vec;
  logic       new_hold;
  slot_vec_t  slot_release;

  dh_port_sched #(
      .PortIndex(PortIndex)
  ) u_sched (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ent_q               (ent_q),
      .older_q             (older_q),
      .slot_need_vec       (slot_need_vec),
      .head_vec            (head_vec),
      .follower_of_vec     (follower_of_vec),
      .merge_hit           (merge_hit),
      .slot_stuck          (slot_stuck),
      .head_needs          (head_needs),
      .keep_owed           (keep_owed),
      .slot_release        (slot_release),
      .rd_alloc_valid      (rd_alloc_valid),
      .rd_alloc            (rd_alloc),
      .rd_idx              (rd_idx),
      .new_hold            (new_hold),
      .port_arb_req_valid  (port_arb_req_valid),
      .port_arb_req        (port_arb_req),
      .arb_port_req_ready  (arb_port_req_ready),
      .ram_re              (ram_re),
      .ram_raddr           (ram_raddr),
      .accept              (accept),
      .withdraw            (withdraw),
      .pres_idx_q          (pres_idx_q),
      .pick_any            (pick_any),
      .pick_vec            (pick_vec),
      .pick_take           (pick_take),
      .pick_new            (pick_new),
      .slot_low            (slot_low),
      .data_cpl_valid      (data_cpl_valid),
      .data_cpl            (data_cpl),
      .mshr_port_cpl       (mshr_port_cpl),
      .mshr_port_merge_wake(mshr_port_merge_wake),
      .port_mshr_cpl_ready (port_mshr_cpl_ready),
      .port_mshr_back      (port_mshr_back),
      .mshr_accept         (mshr_accept),
      .mshr_take           (mshr_take),
      .mshr_slot           (mshr_slot),
      .merge_take          (merge_take),
      .merge_back          (merge_back),
      .merge_slot          (merge_slot),
      .r_take              (r_take),
      .r_line_done         (r_line_done),
      .r_line_idx          (r_line_idx),
      .r_start             (r_start),
      .r_leave_vec         (r_leave_vec),
      .b_take              (b_take),
      .b_start             (b_start),
      .b_leave_vec         (b_leave_vec),
      .slot_data_we        (slot_data_we),
      .slot_data_idx       (slot_data_idx),
      .slot_mshr_we        (slot_mshr_we),
      .slot_mshr_idx       (slot_mshr_idx)
  );

  // ===========================================================================
  // Ordering links of new entries
  // ===========================================================================
  entry_vec_t line_done_vec;
  entry_vec_t outcome_done_vec;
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
  // Return slot release
  // ===========================================================================
  // A read gives up its slot when it parks or is owned, and when its R line
  // leaves unless it keeps the slot for wrapped beats. None of these falls in
  // the cycle the entry takes a slot, so the registered slot is the one freed.
  entry_vec_t drop_vec;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      drop_vec[e] = (outcome_hit[e] && (ent_q[e].kind == OpRead) &&
                     (outcome_kind[e] inside {OutOwned, OutParkTrk, OutParkEvict, OutParkSet,
                                              OutParkCredit, OutParkSlot})) ||
                    (r_leave_vec[e] && !ent_q[e].keep_slot);
    end
    for (int unsigned s = 0; s < PortReturnSlots; s++) begin
      entry_vec_t owner_vec;
      for (int unsigned e = 0; e < Entries; e++) begin
        owner_vec[e] = ent_q[e].has_slot && (ent_q[e].slot == ret_slot_t'(s));
      end
      slot_release[s] = |(drop_vec & owner_vec);
    end
  end

  // ===========================================================================
  // Entry next state
  // ===========================================================================
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      entry_t cur;
      entry_t nxt;
      cur = ent_q[e];
      nxt = cur;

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
              if (wake_hit[e]) begin
                nxt.state  = EntWait;
                nxt.replay = !mshr_port_wake.retry;
                nxt.trk    = mshr_port_wake.retry ? '0 : mshr_port_wake.trk;
              end
            end
            OutParkTrk: begin
              nxt.state    = release_of(outcome_trk[e]) ? EntWait : EntParkTrk;
              nxt.park_trk = outcome_trk[e];
            end
            OutParkEvict: begin
              nxt.state = evict_rel.valid ? EntWait : EntParkEvict;
            end
            OutParkSet: begin
              nxt.state     = mshr_rel_trk[cur.addr[BankWidth-1:0]].valid ? EntWait : EntParkSet;
              nxt.park_tick = 1'b0;
            end
            OutParkCredit: begin
              nxt.state = csr_port_flush_done ? EntWait : EntParkCredit;
            end
            OutParkSlot: begin
              nxt.state = EntWait;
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

        if (drop_vec[e]) begin
          nxt.has_slot = 1'b0;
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
  // Registers
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        ent_q[e]   <= '0;
        older_q[e] <= '0;
      end
      wr_starve_q  <= 1'b0;
      tick_q       <= '0;
      idle_q       <= 1'b1;
      held_q       <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        ent_q[e]   <= ent_d[e];
        older_q[e] <= older_d[e];
      end
      wr_starve_q <= wr_alloc_want;
      tick_q      <= tick_q + 3'd1;
      idle_q      <= !(|valid_vec);
      held_q      <= held_d;
    end
  end

  assign port_arb_idle      = idle_q;

endmodule
