// -----------------------------------------------------------------------------
// dh_port_table.sv : outstanding line requests and their states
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
    input  logic           rd_burst_new,
    input  logic           wr_burst_new,
    input  lines_part_t    rd_part_new,
    input  lines_part_t    wr_part_new,
    input  burst_lines_t   rd_lines_last,
    input  burst_lines_t   wr_lines_last,
    // presentation
    output logic           port_arb_req_valid,
    output port_req_t      port_arb_req,
    input  logic           arb_port_req_ready,
    output logic           ram_re,
    output port_slot_t     ram_raddr,
    // pipeline
    input  outcome_t       tag_outcome_t3     [NumBanks],
    input  logic           data_cpl_valid,
    input  port_cpl_t      data_cpl,
    input  port_cpl_t      mshr_port_cpl,
    output port_credit_t   port_mshr_cpl_credit,
    input  trk_wake_t      mshr_port_wake,
    input  merge_wake_t    mshr_port_merge_wake,
    output merge_back_t    port_mshr_back,
    input  trk_release_t   mshr_rel_trk       [NumBanks],
    // Any eviction release wakes, whatever its entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  evict_release_t evict_rel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           csr_port_flush_done,
    // responses
    input  logic           r_take,
    output r_start_t       r_start,
    input  logic           r_line_done,
    input  port_slot_t     r_line_idx,
    input  logic           r_held_valid,
    input  port_slot_t     r_held_idx,
    input  logic           b_take,
    output b_start_t       b_start,
    input  logic           b_held_valid,
    input  port_slot_t     b_held_idx,
    input  burst_lines_t   b_sent_lines,
    output logic           slot_data_we,
    output ret_slot_t      slot_data_idx,
    output logic           slot_mshr_we,
    output ret_slot_t      slot_mshr_idx,
    // head report
    output entry_vec_t     table_head_vec,
    output entry_vec_t     table_complete_vec
);

  localparam int unsigned Entries = PortOutstanding;
  localparam port_idx_t PortId = port_idx_t'(PortIndex);

  // ===========================================================================
  // State
  // ===========================================================================
  entry_t           ent_q           [Entries];
  entry_t           ent_d           [Entries];
  entry_vec_t       older_q         [Entries];
  entry_vec_t       primary_q;

  // ===========================================================================
  // Entry summaries
  // ===========================================================================
  entry_vec_t valid_vec;
  entry_vec_t line_busy_vec;
  entry_vec_t r_live_vec;
  entry_vec_t b_live_vec;
  entry_vec_t follower_of_vec;
  entry_vec_t slot_take_vec;
  entry_vec_t slot_give_vec;
  entry_vec_t r_held_vec;
  entry_vec_t b_held_vec;

  // Last beats and B still waiting on the engine
  assign r_held_vec = r_held_valid ? entry_vec_t'(1) << r_held_idx : '0;
  assign b_held_vec = b_held_valid ? entry_vec_t'(1) << b_held_idx : '0;

  always_comb begin
    follower_of_vec = '0;
    slot_give_vec   = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      valid_vec[e] = (ent_q[e].state != EntIdle);
      line_busy_vec[e] = ent_q[e].line_req && (ent_q[e].state inside {EntWait, EntPresent,
          EntIssued, EntParkTrk, EntParkEvict, EntParkSet, EntParkFlush, EntOwned});
      r_live_vec[e] = valid_vec[e] && ent_q[e].uses_r && !ent_q[e].r_sent;
      b_live_vec[e] = valid_vec[e] && ent_q[e].uses_b && !ent_q[e].b_sent;
      if (valid_vec[e] && ent_q[e].follower) begin
        follower_of_vec[ent_q[e].head_idx] = 1'b1;
      end

      // Return slot handed from a sent first line to its wrapped beats
      slot_take_vec[e] = valid_vec[e] && ent_q[e].slot_wait && ent_q[ent_q[e].head_idx].r_sent &&
                         !r_held_vec[ent_q[e].head_idx];
      if (slot_take_vec[e]) begin
        slot_give_vec[ent_q[e].head_idx] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Pipeline events
  // ===========================================================================
  logic       [NumBanks-1:0] outcome_mine;
  entry_vec_t                outcome_hit;
  outcome_e                  outcome_kind [Entries];
  trk_idx_t                  outcome_trk  [Entries];
  logic       [ Entries-1:0] outcome_both;
  logic       [ Entries-1:0] outcome_primary;
  entry_vec_t                wake_hit;
  entry_vec_t                merge_hit;
  entry_vec_t                data_hit;
  entry_vec_t                park_vec;
  entry_vec_t                urge_vec;
  entry_vec_t                urge_now_vec;

  // Snoop parks are taken one cycle after T3 from a register, so the tracker
  // compare with every entry stays off the outcome input. A park is then
  // seen as if it came a cycle later, against the entries of that cycle.
  logic     [NumBanks-1:0] snoop_park_q;
  trk_idx_t                snoop_trk_q  [NumBanks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_park_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        snoop_park_q[b] <= snoop_parks(tag_outcome_t3[b]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (tag_outcome_t3[b].valid) begin
        snoop_trk_q[b] <= tag_outcome_t3[b].trk;
      end
    end
  end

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
      outcome_trk[e]  = tag_outcome_t3[bank].trk;
      outcome_both[e] = tag_outcome_t3[bank].retry_both_groups;
      outcome_primary[e] = !tag_outcome_t3[bank].credit_return;
      // Snoop parks on the tracker that owns the entry or that its replay serves
      park_vec[e]     = snoop_park_q[bank] &&
                        (((ent_q[e].state == EntOwned) && (snoop_trk_q[bank] == ent_q[e].park_trk)) ||
                         (ent_q[e].replay &&
                          (ent_q[e].state inside {EntWait, EntPresent, EntIssued}) &&
                          (snoop_trk_q[bank] == ent_q[e].trk)));
      urge_vec[e]     = park_vec[e] && (ent_q[e].state inside {EntWait, EntPresent});
      // The request formed or held in the park's own cycle is marked urgent at
      // once, because the registered park above reaches it a cycle too late
      urge_now_vec[e] = ent_q[e].replay && (ent_q[e].state inside {EntWait, EntPresent}) &&
                        snoop_parks_on(tag_outcome_t3[bank], ent_q[e].trk);
      wake_hit[e]     = mshr_port_wake.valid && (mshr_port_wake.port == PortId) &&
                        (mshr_port_wake.slot == port_slot_t'(e));
      merge_hit[e]    = mshr_port_merge_wake.valid && mshr_port_merge_wake.ports[PortId] &&
                        (ent_q[e].state == EntOwned) &&
                        (ent_q[e].park_trk == mshr_port_merge_wake.trk);
      data_hit[e]     = data_cpl_valid && (data_cpl.slot == port_slot_t'(e)) &&
                        (ent_q[e].state == EntDone);
    end
  end

  function automatic logic release_of(trk_idx_t trk);
    logic hit;
    hit = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      hit |= mshr_rel_trk[b].valid && (mshr_rel_trk[b].trk == trk);
    end
    return hit;
  endfunction

  // ===========================================================================
  // Parts
  // ===========================================================================
  entry_vec_t rd_new_vec;
  entry_vec_t wr_new_vec;
  link_t      rd_link;
  link_t      wr_link;
  logic       fin_link_valid;
  port_slot_t fin_link_idx;
  port_slot_t fin_line_pred;
  logic       fin_line_wait;
  logic       fin_line_tail;
  entry_vec_t line_tail_clear;
  entry_vec_t r_tail_clear;
  entry_vec_t b_tail_clear;
  logic       new_hold;
  port_slot_t rd_idx;
  entry_vec_t line_done_vec;
  entry_vec_t outcome_done_vec;
  entry_vec_t r_leave_vec;
  entry_vec_t b_leave_vec;
  port_slot_t b_idx;
  entry_vec_t free_vec;
  entry_vec_t slot_need_vec;
  entry_vec_t head_vec;
  logic       pick_head_ok;
  logic       pick_other_ok;
  logic       new_grant;
  ret_slot_t  pick_slot;
  logic       accept;
  logic       withdraw;
  port_slot_t pres_idx_q;
  logic       pick_any;
  entry_vec_t pick_vec;
  logic       pick_may;
  logic       pick_take;
  logic       pick_new;
  logic       mshr_accept;
  logic       mshr_take;
  ret_slot_t  mshr_slot;
  logic       merge_take;
  logic       merge_back;
  ret_slot_t  merge_slot;
  slot_vec_t  slot_release;

  assign table_rd_idx   = rd_idx;
  assign table_head_vec = head_vec;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      table_complete_vec[e] = (ent_q[e].state == EntComplete);
    end
  end

  dh_port_link u_link (
      .clk             (clk),
      .rst_n           (rst_n),
      .alive           (alive),
      .ent_q           (ent_q),
      .valid_vec       (valid_vec),
      .line_busy_vec   (line_busy_vec),
      .r_live_vec      (r_live_vec),
      .b_live_vec      (b_live_vec),
      .table_room      (table_room),
      .table_rd_ok     (table_rd_ok),
      .table_rd_idx    (rd_idx),
      .table_wr_ok     (table_wr_ok),
      .table_wr_idx    (table_wr_idx),
      .rd_alloc_valid  (rd_alloc_valid),
      .rd_alloc        (rd_alloc),
      .wr_alloc_valid  (wr_alloc_valid),
      .wr_alloc        (wr_alloc),
      .wr_alloc_want   (wr_alloc_want),
      .wr_finish       (wr_finish),
      .rd_burst_new    (rd_burst_new),
      .wr_burst_new    (wr_burst_new),
      .rd_part_new     (rd_part_new),
      .wr_part_new     (wr_part_new),
      .rd_lines_last   (rd_lines_last),
      .wr_lines_last   (wr_lines_last),
      .rd_new_vec      (rd_new_vec),
      .wr_new_vec      (wr_new_vec),
      .line_done_vec   (line_done_vec),
      .outcome_done_vec(outcome_done_vec),
      .r_leave_vec     (r_leave_vec),
      .b_leave_vec     (b_leave_vec),
      .free_vec        (free_vec),
      .b_sent_lines    (b_sent_lines),
      .rd_link         (rd_link),
      .wr_link         (wr_link),
      .fin_link_valid  (fin_link_valid),
      .fin_link_idx    (fin_link_idx),
      .fin_line_pred   (fin_line_pred),
      .fin_line_wait   (fin_line_wait),
      .fin_line_tail   (fin_line_tail),
      .line_tail_clear (line_tail_clear),
      .r_tail_clear    (r_tail_clear),
      .b_tail_clear    (b_tail_clear),
      .new_hold        (new_hold),
      .older_q         (older_q)
  );

  dh_port_slot #(
      .PortIndex(PortIndex)
  ) u_slot (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ent_q               (ent_q),
      .older_q             (older_q),
      .valid_vec           (valid_vec),
      .r_live_vec          (r_live_vec),
      .primary_vec         (primary_q),
      .slot_need_vec       (slot_need_vec),
      .head_vec            (head_vec),
      .keep_any            (table_rd_keep),
      .pick_head_ok        (pick_head_ok),
      .pick_other_ok       (pick_other_ok),
      .new_grant           (new_grant),
      .pick_slot           (pick_slot),
      .pick_may            (pick_may),
      .pick_take           (pick_take),
      .pick_new            (pick_new),
      .mshr_port_cpl       (mshr_port_cpl),
      .mshr_port_merge_wake(mshr_port_merge_wake),
      .data_cpl            (data_cpl),
      .port_mshr_cpl_credit(port_mshr_cpl_credit),
      .mshr_accept         (mshr_accept),
      .mshr_take           (mshr_take),
      .mshr_slot           (mshr_slot),
      .merge_hit           (merge_hit),
      .merge_take          (merge_take),
      .merge_back          (merge_back),
      .merge_slot          (merge_slot),
      .port_mshr_back      (port_mshr_back),
      .data_cpl_valid      (data_cpl_valid),
      .slot_data_we        (slot_data_we),
      .slot_data_idx       (slot_data_idx),
      .slot_mshr_we        (slot_mshr_we),
      .slot_mshr_idx       (slot_mshr_idx),
      .slot_release        (slot_release)
  );

  dh_port_pick u_pick (
      .clk               (clk),
      .rst_n             (rst_n),
      .ent_q             (ent_q),
      .older_q           (older_q),
      .slot_need_vec     (slot_need_vec),
      .head_vec          (head_vec),
      .follower_of_vec   (follower_of_vec),
      .urge_vec          (urge_vec),
      .urge_now_vec      (urge_now_vec),
      .pick_head_ok      (pick_head_ok),
      .pick_other_ok     (pick_other_ok),
      .new_grant         (new_grant),
      .rd_alloc_valid    (rd_alloc_valid),
      .rd_alloc          (rd_alloc),
      .rd_idx            (rd_idx),
      .new_hold          (new_hold),
      .port_arb_req_valid(port_arb_req_valid),
      .port_arb_req      (port_arb_req),
      .arb_port_req_ready(arb_port_req_ready),
      .ram_re            (ram_re),
      .ram_raddr         (ram_raddr),
      .accept            (accept),
      .withdraw          (withdraw),
      .pres_idx_q        (pres_idx_q),
      .pick_any          (pick_any),
      .pick_vec          (pick_vec),
      .pick_may          (pick_may),
      .pick_take         (pick_take),
      .pick_new          (pick_new),
      .data_hit          (data_hit),
      .data_resp         (data_cpl.resp),
      .r_take            (r_take),
      .r_line_done       (r_line_done),
      .r_line_idx        (r_line_idx),
      .r_start           (r_start),
      .r_leave_vec       (r_leave_vec),
      .b_take            (b_take),
      .b_start           (b_start),
      .b_leave_vec       (b_leave_vec),
      .b_idx             (b_idx)
  );

  // ===========================================================================
  // Entry events
  // ===========================================================================
  entry_vec_t fold_vec;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      outcome_done_vec[e] = outcome_hit[e] && !(outcome_kind[e] inside {OutOwned, OutParkTrk,
          OutParkEvict, OutParkSet, OutParkFlush, OutRetry});
      line_done_vec[e] = outcome_done_vec[e] ||
                         (mshr_accept && (mshr_port_cpl.slot == port_slot_t'(e)));
      free_vec[e] = (ent_q[e].state == EntComplete) &&
                    (!ent_q[e].uses_r || (ent_q[e].r_sent && !r_held_vec[e])) &&
                    (!ent_q[e].uses_b || (ent_q[e].b_sent && !b_held_vec[e])) && !ent_q[e].keep_slot;
    end
    fold_vec = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (free_vec[e] && ent_q[e].follower && ent_q[e].resp[1]) begin
        fold_vec[ent_q[e].head_idx] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Entry next state
  // ===========================================================================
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
        nxt            = new_entry(rd_alloc, rd_link);
        nxt.state      = rd_alloc.line_req ? (pick_new ? EntPresent : EntWait) : EntComplete;
        nxt.has_slot   = pick_new;
        nxt.slot       = pick_slot;
        nxt.head_idx   = rd_alloc.slot_wait ? rd_alloc.head_idx : port_slot_t'(e);
        nxt.split_done = 1'b1;
      end else if (wr_new_vec[e]) begin
        // New write segment
        nxt       = new_entry(wr_alloc, wr_link);
        nxt.state = EntFill;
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
        if (line_tail_clear[e]) begin
          nxt.line_tail = 1'b0;
        end
        if (r_tail_clear[e]) begin
          nxt.r_tail = 1'b0;
        end
        if (b_tail_clear[e]) begin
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
          if (slot_need_vec[e]) begin
            nxt.has_slot = 1'b1;
            nxt.slot     = pick_slot;
          end
        end

        // An owned entry keeps a park on its tracker in the urgent flag, which
        // takes effect only if the entry is woken as a replay
        if (park_vec[e]) begin
          nxt.urgent = 1'b1;
        end

        // Outcome
        if (outcome_hit[e]) begin
          nxt.urgent = (cur.urgent || park_vec[e]) && (outcome_kind[e] == OutRetry) &&
                       outcome_both[e];
          case (outcome_kind[e])
            OutDone: nxt.state = EntDone;
            OutOwned: begin
              nxt.state    = EntOwned;
              nxt.park_trk = outcome_trk[e];
              drop_slot    = (cur.kind == OpRead);
              if (wake_hit[e]) begin
                nxt.state  = EntWait;
                nxt.replay = !mshr_port_wake.retry;
                nxt.urgent = mshr_port_wake.urgent;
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
              // The outcome cycle, the pick and the cycle that leaves the
              // park take 3 of the cycles before it is presented again
              nxt.state     = mshr_rel_trk[cur.addr[BankWidth-1:0]].valid ? EntWait : EntParkSet;
              nxt.park_wait = park_wait_t'(ParkSetCycles - 3);
              drop_slot     = (cur.kind == OpRead);
            end
            OutParkFlush: begin
              nxt.state = csr_port_flush_done ? EntWait : EntParkFlush;
              drop_slot = (cur.kind == OpRead);
            end
            OutRetry: begin
              nxt.state       = EntWait;
              nxt.both_groups = cur.both_groups || outcome_both[e];
            end
            default: begin
              // No data follows an error, so the slot goes back and R sends zeros
              nxt.state = EntComplete;
              nxt.resp  = AxiRespSlvErr;
              drop_slot = !cur.keep_slot;
            end
          endcase
          // A read replay that is not served goes back as a new request and
          // takes a credit again, unless it only has to try both way groups.
          if ((cur.kind == OpRead) && !(outcome_kind[e] inside {OutDone, OutOwned}) &&
              !((outcome_kind[e] == OutRetry) && outcome_both[e])) begin
            nxt.replay = 1'b0;
            nxt.urgent = 1'b0;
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
            if (mshr_rel_trk[cur.addr[BankWidth-1:0]].valid || (cur.park_wait == '0)) begin
              nxt.state = EntWait;
            end
            nxt.park_wait = cur.park_wait - park_wait_t'(1);
          end
          EntParkFlush: begin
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
              nxt.urgent = 1'b0;
              nxt.trk    = '0;
            end
            // A snoop that parked after the F2 decision, up to the wake cycle,
            // makes the write or atomic replay urgent. A read woken here had
            // its tracker freed at F2, which also woke the snoop.
            if (wake_hit[e]) begin
              nxt.state  = EntWait;
              nxt.replay = !mshr_port_wake.retry;
              nxt.urgent = !mshr_port_wake.retry &&
                           (mshr_port_wake.urgent || ((cur.kind != OpRead) && nxt.urgent));
              nxt.trk    = mshr_port_wake.retry ? '0 : mshr_port_wake.trk;
            end
            if (merge_hit[e]) begin
              nxt.state  = EntWait;
              nxt.replay = !mshr_port_merge_wake.retry && !merge_back;
              nxt.urgent = nxt.replay && nxt.urgent;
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
        if (mshr_accept && (mshr_port_cpl.slot == port_slot_t'(e))) begin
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

        // Return slot of a read that parks or is owned, or of a sent line
        if (drop_slot && nxt.has_slot) begin
          nxt.has_slot = 1'b0;
          slot_release[nxt.slot] = 1'b1;
        end
      end

      // Write assembly
      if (wr_finish.valid && (wr_finish.idx == port_slot_t'(e))) begin
        nxt.state     = nxt.line_req ? EntWait : EntComplete;
        nxt.full      = wr_finish.full;
        nxt.line_wait = fin_line_tail;
        nxt.line_tail = fin_line_tail;
      end
      if (fin_link_valid && (fin_link_idx == port_slot_t'(e))) begin
        nxt.line_pred = fin_line_pred;
        nxt.line_wait = fin_line_wait;
      end
      if (wr_finish.valid && wr_finish.burst_last && (wr_finish.head_idx == port_slot_t'(e))) begin
        nxt.split_done = 1'b1;
      end

      ent_d[e] = nxt;
    end
  end

  // ===========================================================================
  // Primary reads
  // ===========================================================================
  // A request owned by a tracker it did not allocate returns its credit at T3,
  // which tells a merged request from the primary. Only a primary is answered
  // by a tracker completion.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primary_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (outcome_hit[e]) begin
          primary_q[e] <= (outcome_kind[e] == OutOwned) && outcome_primary[e];
        end
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        ent_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        ent_q[e] <= ent_d[e];
      end
    end
  end

endmodule
