// -----------------------------------------------------------------------------
// dh_port_sched.sv : presentation pick, return slot grants, R and B picks
// -----------------------------------------------------------------------------
module dh_port_sched
  import dh_pkg::*;
  import dh_port_pkg::*;
#(
    parameter int unsigned PortIndex = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    // entries
    input  entry_t      ent_q              [PortOutstanding],
    input  entry_vec_t  older_q            [PortOutstanding],
    input  entry_vec_t  slot_need_vec,
    input  entry_vec_t  head_vec,
    input  entry_vec_t  follower_of_vec,
    input  entry_vec_t  merge_hit,
    input  logic        slot_stuck,
    input  logic        head_needs,
    input  logic        keep_owed,
    input  slot_vec_t   slot_release,
    // new read
    input  logic        rd_alloc_valid,
    // Only the line fields of a new read are presented
    /* verilator lint_off UNUSEDSIGNAL */
    input  ent_alloc_t  rd_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  port_slot_t  rd_idx,
    input  logic        new_hold,
    // presentation
    output logic        port_arb_req_valid,
    output port_req_t   port_arb_req,
    input  logic        arb_port_req_ready,
    output logic        ram_re,
    output port_slot_t  ram_raddr,
    output logic        accept,
    output logic        withdraw,
    output port_slot_t  pres_idx_q,
    output logic        pick_any,
    output entry_vec_t  pick_vec,
    output logic        pick_take,
    output logic        pick_new,
    output ret_slot_t   slot_low,
    // completions and merge wakes
    input  logic        data_cpl_valid,
    // Completions are matched by slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  port_cpl_t   data_cpl,
    input  port_cpl_t   mshr_port_cpl,
    input  merge_wake_t mshr_port_merge_wake,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        port_mshr_cpl_ready,
    output merge_back_t port_mshr_back,
    output logic        mshr_accept,
    output logic        mshr_take,
    output ret_slot_t   mshr_slot,
    output logic        merge_take,
    output logic        merge_back,
    output ret_slot_t   merge_slot,
    // responses
    input  logic        r_take,
    input  logic        r_line_done,
    input  port_slot_t  r_line_idx,
    output r_start_t    r_start,
    output entry_vec_t  r_leave_vec,
    input  logic        b_take,
    output b_start_t    b_start,
    output entry_vec_t  b_leave_vec,
    output logic        slot_data_we,
    output ret_slot_t   slot_data_idx,
    output logic        slot_mshr_we,
    output ret_slot_t   slot_mshr_idx
);

  localparam int unsigned Entries = PortOutstanding;
  localparam port_idx_t PortId = port_idx_t'(PortIndex);

  // ===========================================================================
  // State
  // ===========================================================================
  slot_vec_t  slot_free_q;
  logic       pres_valid_q;
  port_req_t  pres_req_q;
  logic       mshr_mine;
  port_slot_t mshr_idx;

  assign mshr_mine = mshr_port_cpl.valid && (mshr_port_cpl.port == PortId);
  assign mshr_idx  = mshr_port_cpl.slot;

  // ===========================================================================
  // Return slot counts
  // ===========================================================================
  // The grants below are taken in the order pick, completion, merge wake. Each
  // later grant selects between counts made from the registered free vector,
  // so no grant waits on the slot vector left by the one before it.
  logic      slot_any;
  logic      slot_pair;
  logic      slot_triple;
  logic      slot_quad;
  ret_slot_t slot_next;
  ret_slot_t slot_high;

  assign slot_any    = |slot_free_q;
  assign slot_pair   = slot_two(slot_free_q);
  assign slot_triple = slot_three(slot_free_q);
  assign slot_quad   = &slot_free_q;
  assign slot_low    = slot_lowest(slot_free_q);
  assign slot_next   = slot_lowest(slot_free_q & ~(slot_vec_t'(1) << slot_low));
  assign slot_high   = slot_highest(slot_free_q);

  // ===========================================================================
  // Presentation pick
  // ===========================================================================
  entry_vec_t eligible_vec;
  entry_vec_t replay_vec;
  entry_vec_t cand_vec;
  logic       pres_load;
  port_slot_t pick_idx;
  logic       pick_may;
  logic       new_grant;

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
  assign pick_take = pick_any && (|(pick_vec & slot_need_vec));

  // The completion and merge grants count a slot for the pick whenever an
  // eligible entry needs one, and keep the reserve even when the pick is the
  // oldest line, so they do not wait on the age pick. A completion may then
  // wait a cycle for a slot the pick does not take.
  assign pick_may  = pres_load && (|(eligible_vec & slot_need_vec));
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
  // The completion takes the highest free slot and the pick the lowest.
  logic      mshr_needs;
  logic      mshr_head;
  logic      mshr_grant;

  assign mshr_needs = slot_need_vec[mshr_idx];
  assign mshr_head  = head_vec[mshr_idx];
  assign mshr_grant = pick_may ?
                      (slot_pair && (mshr_head || ((!head_needs || slot_triple) &&
                                                   (!keep_owed || slot_quad)))) :
                      (slot_any && (mshr_head || ((!head_needs || slot_pair) &&
                                                  (!keep_owed || slot_triple))));
  assign port_mshr_cpl_ready = !mshr_needs || mshr_grant;
  assign mshr_accept = mshr_mine && port_mshr_cpl_ready && (ent_q[mshr_idx].state == EntOwned);
  assign mshr_take = mshr_accept && mshr_needs;
  assign mshr_slot = slot_high;

  // ===========================================================================
  // Merge wake
  // ===========================================================================
  // A woken read takes its return slot now. Without one it goes back as a new
  // request, so that no tracker waits on the engine's R channel.
  logic [2:0] merge_left;
  logic       head_needs_mshr;
  logic       merge_any;
  logic       merge_needs;
  logic       merge_head;
  logic       merge_grant;

  // Free slots left after the pick and the completion, as at least one, two, three
  always_comb begin
    case ({pick_may, mshr_take})
      2'b00:   merge_left = {slot_triple, slot_pair, slot_any};
      2'b11:   merge_left = {1'b0, slot_quad, slot_triple};
      default: merge_left = {slot_quad, slot_triple, slot_pair};
    endcase
  end

  assign head_needs_mshr = slot_stuck || (head_needs && !(mshr_take && mshr_head));
  assign merge_any = |merge_hit;
  assign merge_needs = merge_any && !mshr_port_merge_wake.retry && (|(merge_hit & slot_need_vec));
  assign merge_head = |(merge_hit & head_vec);
  assign merge_grant = merge_left[0] && (merge_head || ((!head_needs_mshr || merge_left[1]) &&
                                                        (!keep_owed || merge_left[2])));
  assign merge_take = merge_needs && merge_grant;
  assign merge_back = merge_needs && !merge_grant;
  assign merge_slot = pick_take ? slot_next : slot_low;

  // ===========================================================================
  // R and B picks
  // ===========================================================================
  // The oldest complete entry is found from registers alone. An entry whose
  // data completion arrives this cycle starts instead when no complete entry
  // is older, so the late completion only steers the final select.
  entry_vec_t r_open_vec;
  entry_vec_t r_ready_vec;
  entry_vec_t r_behind_vec;
  entry_vec_t r_oldest_vec;
  entry_vec_t one_beat_vec;
  entry_vec_t r_pick_vec;
  port_slot_t data_idx;
  logic       data_first;
  port_slot_t r_oldest_idx;
  port_slot_t r_idx;
  entry_vec_t b_cand_vec;
  entry_vec_t b_pick_vec;
  port_slot_t b_idx;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      r_open_vec[e]   = ent_q[e].uses_r && !ent_q[e].r_sent && !ent_q[e].r_wait &&
                        !ent_q[e].slot_wait;
      r_ready_vec[e]  = r_open_vec[e] && (ent_q[e].state == EntComplete);
      one_beat_vec[e] = (ent_q[e].seg.beats == beat_count_t'(1));
      b_cand_vec[e]   = (ent_q[e].state == EntComplete) && ent_q[e].uses_b && !ent_q[e].b_sent &&
                        !ent_q[e].b_wait && ent_q[e].split_done && !follower_of_vec[e];
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      r_behind_vec[e] = |(r_ready_vec & older_q[e]);
      r_oldest_vec[e] = r_ready_vec[e] && !r_behind_vec[e];
      b_pick_vec[e]   = b_take && b_cand_vec[e] && !(|(b_cand_vec & older_q[e]));
    end
  end

  assign data_idx     = data_cpl.slot;
  assign data_first   = data_cpl_valid && r_open_vec[data_idx] &&
                        (ent_q[data_idx].state == EntDone) && !r_behind_vec[data_idx];
  assign r_oldest_idx = entry_encode(r_oldest_vec);
  assign r_idx        = data_first ? data_idx : r_oldest_idx;
  assign r_pick_vec   = !r_take ? '0 : data_first ? (entry_vec_t'(1) << data_idx) : r_oldest_vec;
  assign b_idx        = entry_encode(b_pick_vec);
  assign r_leave_vec  = (r_line_done ? entry_vec_t'(1) << r_line_idx : '0) |
                        (r_pick_vec & one_beat_vec);
  assign b_leave_vec  = b_pick_vec;

  always_comb begin
    r_start       = '0;
    r_start.valid = r_take && (data_first || (|r_ready_vec));
    r_start.idx   = r_idx;
    r_start.seg   = ent_q[r_idx].seg;
    r_start.slot  = ent_q[r_idx].slot;
    r_start.resp  = ent_q[r_idx].resp;
    if (data_first) begin
      r_start.src  = RSrcData;
      r_start.resp = resp_merge(ent_q[data_idx].resp, data_cpl.resp);
    end else if (ent_q[r_oldest_idx].has_slot) begin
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
  assign slot_data_we  = data_cpl_valid && (ent_q[data_idx].state == EntDone) &&
                         ent_q[data_idx].has_slot;
  assign slot_data_idx = ent_q[data_idx].slot;
  assign slot_mshr_we  = mshr_accept && ent_q[mshr_idx].needs_slot;
  assign slot_mshr_idx = mshr_take ? mshr_slot : ent_q[mshr_idx].slot;

  // ===========================================================================
  // Return slots
  // ===========================================================================
  slot_vec_t slot_free_d;

  always_comb begin
    slot_free_d = slot_free_q;
    if (pick_take || pick_new) begin
      slot_free_d[slot_low] = 1'b0;
    end
    if (mshr_take) begin
      slot_free_d[mshr_slot] = 1'b0;
    end
    if (merge_take) begin
      slot_free_d[merge_slot] = 1'b0;
    end
    slot_free_d |= slot_release;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  port_req_t pres_req_d;
  port_req_t pick_req;

  // Picked entry as a one-hot select, so the fields wait only on the pick vector
  always_comb begin
    pick_req = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      port_req_t ent_req;
      ent_req             = '0;
      ent_req.kind        = ent_q[e].kind;
      ent_req.addr        = ent_q[e].addr;
      ent_req.alloc       = ent_q[e].alloc;
      ent_req.full        = ent_q[e].full;
      ent_req.amo         = ent_q[e].amo;
      ent_req.slot        = port_slot_t'(e);
      ent_req.replay      = ent_q[e].replay;
      ent_req.trk         = ent_q[e].trk;
      ent_req.both_groups = ent_q[e].both_groups;
      pick_req            = port_req_t'(pick_req | (pick_vec[e] ? ent_req : '0));
    end
  end

  always_comb begin
    pres_req_d = pres_req_q;
    if (pick_any) begin
      pres_req_d = pick_req;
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
      slot_free_q    <= '1;
      pres_valid_q   <= 1'b0;
      pres_idx_q     <= '0;
      pres_req_q     <= '0;
      port_mshr_back <= '0;
    end else begin
      slot_free_q <= slot_free_d;
      if (pres_load) begin
        pres_valid_q <= pick_any || pick_new;
      end
      if (pick_any || pick_new) begin
        pres_idx_q <= pick_any ? pick_idx : rd_idx;
        pres_req_q <= pres_req_d;
      end
      port_mshr_back.valid <= merge_back;
      if (merge_back) begin
        port_mshr_back.trk <= mshr_port_merge_wake.trk;
      end
    end
  end

  assign port_arb_req_valid = pres_valid_q;
  assign port_arb_req       = pres_req_q;

endmodule
