// -----------------------------------------------------------------------------
// dh_port_chk.sv : engine port assertions, bound to dh_port
// -----------------------------------------------------------------------------
// The checker samples whole structures of which only some fields are checked
/* verilator lint_off UNUSEDSIGNAL */
// Reset is sampled by the assertions as well as used to disable them
/* verilator lint_off SYNCASYNCNET */
module dh_port_chk
  import dh_pkg::*;
  import dh_port_pkg::*;
#(
    parameter int unsigned PortIndex = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             eng_awready,
    input logic                             eng_wready,
    input axi_w_t                           eng_w,
    input logic                             eng_bvalid,
    input logic                             eng_bready,
    input axi_b_t                           eng_b,
    input logic                             eng_arready,
    input logic                             eng_rvalid,
    input logic                             eng_rready,
    input axi_r_t                           eng_r,
    input logic                             port_arb_req_valid,
    input port_req_t                        port_arb_req,
    input line_data_t                       port_arb_req_wdata,
    input line_strb_t                       port_arb_req_wstrb,
    input logic                             arb_port_req_ready,
    input outcome_t                         tag_outcome_t3     [       NumBanks],
    input port_cpl_t                        data_port_cpl_d4   [       NumBanks],
    input port_cpl_t                        mshr_port_cpl,
    input port_credit_t                     port_mshr_cpl_credit,
    input trk_wake_t                        mshr_port_wake,
    input merge_wake_t                      mshr_port_merge_wake,
    input trk_release_t                     mshr_rel_trk       [       NumBanks],
    input logic                             csr_port_flush_done,
    input port_head_t                       port_tag_head,
    // outstanding table
    input entry_t                           ent                [PortOutstanding],
    input entry_vec_t                       ent_older          [PortOutstanding],
    input entry_vec_t                       line_busy_vec,
    input entry_vec_t                       r_live_vec,
    input entry_vec_t                       b_live_vec,
    input logic       [PortReturnSlots-1:0] slot_free,
    input slot_pool_t                       slot_pool,
    input entry_vec_t                       head_vec,
    input logic                             head_wait,
    input logic                             slot_stuck,
    input logic                             keep_owed,
    input logic                             pick_take,
    input logic                             pick_new,
    input entry_vec_t                       pick_vec,
    input ret_slot_t                        pick_slot,
    input logic                             mshr_take,
    input ret_slot_t                        mshr_slot,
    input logic                             merge_take,
    input port_credit_t                     credit_next,
    input cpl_credit_count_t                credit_held,
    input logic                             reserve_held,
    input port_slot_t                       reserve_slot,
    input entry_vec_t                       merge_hit,
    input ret_slot_t                        merge_slot,
    input logic                             rd_alloc_valid,
    input logic                             wr_alloc_valid,
    input port_slot_t                       wr_idx,
    input logic                             r_start_valid,
    input port_slot_t                       r_start_idx,
    input logic                             b_start_valid,
    input port_slot_t                       b_start_idx,
    input logic                             w_handshake,
    input logic                             w_burst_end,
    input logic                             rd_burst_new,
    input logic                             wr_burst_new,
    input lines_part_t                      rd_part_new,
    input lines_part_t                      wr_part_new,
    input burst_lines_t                     rd_lines_last,
    input burst_lines_t                     wr_lines_last,
    input held_count_t                      held,
    input logic                             room,
    input logic                             bursts_both,
    input logic                             bursts_open
);

  localparam port_idx_t PortId = port_idx_t'(PortIndex);

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !eng_arready && !eng_awready && !eng_wready)
  else $error("transfer accepted during reset");

  // ===========================================================================
  // AXI handshakes
  // ===========================================================================
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_rvalid && !eng_rready |=> eng_rvalid && $stable(
      eng_r
  ))
  else $error("R changed while stalled");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_bvalid && !eng_bready |=> eng_bvalid && $stable(
      eng_b
  ))
  else $error("B changed while stalled");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_handshake |-> (eng_w.last == w_burst_end))
  else $error("WLAST does not match AWLEN");

  // A held request may only give way to a replay. The credit report belongs
  // to the port, not to the request, so it is left out.
  port_req_t held_req;

  always_comb begin
    held_req             = port_arb_req;
    held_req.credit_wait = 1'b0;
  end

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_arb_req_valid && !arb_port_req_ready |=>
      port_arb_req_valid && ($stable(
      held_req
  ) || port_arb_req.replay))
  else $error("line request changed while held");

  a_req_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_arb_req_valid && !arb_port_req_ready |=>
      ($stable(
      port_arb_req_wdata
  ) && $stable(
      port_arb_req_wstrb
  )) || port_arb_req.replay)
  else $error("line request data changed while held");

  // ===========================================================================
  // Outstanding table
  // ===========================================================================
  logic                       free_any;
  logic                       free_two;
  int unsigned                held_slots;
  int unsigned                free_slots;
  logic                       line_twice;
  logic                       r_out_of_order;
  logic                       b_out_of_order;
  logic                       outcome_stray;
  logic                       data_stray;
  logic        [NumBanks-1:0] data_mine;
  int unsigned                valid_entries;
  int unsigned                counted_lines;

  always_comb begin
    valid_entries  = 0;
    counted_lines  = 0;
    free_any       = 1'b0;
    held_slots     = 0;
    free_slots     = 0;
    line_twice     = 1'b0;
    r_out_of_order = 1'b0;
    b_out_of_order = 1'b0;
    for (int unsigned e = 0; e < PortOutstanding; e++) begin
      free_any |= (ent[e].state == EntIdle);
      if (ent[e].state != EntIdle) begin
        valid_entries++;
        // A write burst is counted whole at its first entry until its B is taken
        if (ent[e].uses_r) begin
          counted_lines++;
        end else if (!ent[e].follower) begin
          counted_lines += int'(ent[e].b_lines);
        end
      end
      if (ent[e].has_slot) begin
        held_slots++;
      end
      for (int unsigned j = e + 1; j < PortOutstanding; j++) begin
        line_twice |= line_busy_vec[e] && line_busy_vec[j] && (ent[e].addr == ent[j].addr) &&
                      !ent[e].line_wait && !ent[j].line_wait;
      end
      r_out_of_order |= r_start_valid && r_live_vec[e] && ent_older[r_start_idx][e] &&
                        (ent[e].seg.id == ent[r_start_idx].seg.id);
      b_out_of_order |= b_start_valid && b_live_vec[e] && ent_older[b_start_idx][e] &&
                        (ent[e].seg.id == ent[b_start_idx].seg.id);
    end
    for (int unsigned s = 0; s < PortReturnSlots; s++) begin
      if (slot_free[s]) begin
        free_slots++;
      end
    end
    free_two = 1'b0;
    for (int unsigned e = 0; e < PortOutstanding; e++) begin
      if ((ent[e].state == EntIdle) && (port_slot_t'(e) != wr_idx)) begin
        free_two = 1'b1;
      end
    end
    outcome_stray = 1'b0;
    data_stray    = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      outcome_stray |= tag_outcome_t3[b].valid && (tag_outcome_t3[b].src == SrcPort) &&
                       (tag_outcome_t3[b].port == PortId) &&
                       (ent[tag_outcome_t3[b].slot].state != EntIssued);
      data_mine[b] = data_port_cpl_d4[b].valid && (data_port_cpl_d4[b].port == PortId);
      data_stray |= data_mine[b] && (ent[data_port_cpl_d4[b].slot].state != EntDone);
    end
  end

  a_alloc_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_alloc_valid |-> free_any)
  else $error("read allocated into a full table");

  a_alloc_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_alloc_valid |-> (ent[wr_idx].state == EntIdle) && (!rd_alloc_valid || free_two))
  else $error("write allocated into a full table");

  a_held_covers_table :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held) >= int'(valid_entries))
  else $error("more entries in the table than line requests held");

  a_room_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) room |-> (held < held_count_t'(PortOutstanding)))
  else $error("address channels open with the port full");

  a_room_late_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !room && (held < held_count_t'(PortOutstanding)) |-> $past(
      bursts_both
  ))
  else $error("address channels closed below full without a burst on both channels");

  // Line count of new bursts
  burst_lines_t rd_part_lines_q;
  burst_lines_t wr_part_lines_q;

  function automatic burst_lines_t part_lines(lines_part_t part);
    return burst_lines_t'(1) + burst_lines_t'(part.high) + burst_lines_t'(part.more);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_part_lines_q <= '0;
      wr_part_lines_q <= '0;
    end else begin
      rd_part_lines_q <= rd_burst_new ? part_lines(rd_part_new) : '0;
      wr_part_lines_q <= wr_burst_new ? part_lines(wr_part_new) : '0;
    end
  end

  a_rd_count_parts :
  assert property (@(posedge clk) disable iff (!rst_n) rd_lines_last == rd_part_lines_q)
  else $error("AR line count %0d, room check took %0d", rd_lines_last, rd_part_lines_q);

  a_wr_count_parts :
  assert property (@(posedge clk) disable iff (!rst_n) wr_lines_last == wr_part_lines_q)
  else $error("AW line count %0d, room check took %0d", wr_lines_last, wr_part_lines_q);

  a_room_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      bursts_both
  ) |-> (room == (held < held_count_t'(PortOutstanding))))
  else $error("room flag %0d with %0d line requests held", room, held);

  a_held_settles :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bursts_open |-> (int'(held) == int'(counted_lines)))
  else
    $error(
        "%0d line requests held with no burst open, and the table holds %0d", held, counted_lines
    );

  a_one_line_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !line_twice)
  else $error("two requests of one line in flight");

  a_present_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_arb_req_valid |-> !ent[port_arb_req.slot].line_wait)
  else $error("request presented behind an older one of its line");

  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n) !r_out_of_order)
  else $error("R line sent ahead of an older line of its ID");

  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n) !b_out_of_order)
  else $error("B sent ahead of an older write of its ID");

  // ===========================================================================
  // Return slot grants
  // ===========================================================================
  logic        [PortReturnSlots-1:0] take_mask;
  int unsigned                       takes;
  int unsigned                       slot_takes;
  logic                              reserve_taken;
  logic                              head_served;
  logic                              pool_wrong;
  int unsigned                       lent_slots;
  int unsigned                       avail_slots;
  logic                              reserve_head;
  logic                              cpl_needs;
  logic                              cpl_credit_ok;
  int unsigned                       pool_low;
  int unsigned                       pool_high;
  int unsigned                       pool_second;

  // Grants in the order pick, merge wake, credit, from the slots not lent to
  // dh_mshr. A grant to any line but the oldest owed one must leave the
  // reserve that stands at its turn, unless a reserve credit covers that line.
  function automatic void grant_check(input logic take, input logic has_slot, input ret_slot_t slot,
                                      input logic head);
    int unsigned reserve;
    reserve = 1 + int'(((head_wait && !head_served) || slot_stuck) && !reserve_head) +
              int'(keep_owed);
    if (take) begin
      reserve_taken |= head ? (avail_slots < takes + 1) : (avail_slots < takes + reserve);
      if (has_slot) begin
        take_mask[slot] = 1'b1;
        slot_takes++;
      end
      takes++;
      head_served |= head;
    end
  endfunction

  always_comb begin
    lent_slots = int'(credit_held) + int'(port_mshr_cpl_credit.grant) + int'(reserve_held) +
                 int'(port_mshr_cpl_credit.reserve_grant);
    avail_slots = (free_slots > lent_slots) ? free_slots - lent_slots : 0;
    reserve_head = (reserve_held && head_vec[reserve_slot]) ||
                   (port_mshr_cpl_credit.reserve_grant && head_vec[port_mshr_cpl_credit.reserve_slot]);
    take_mask     = '0;
    takes         = 0;
    slot_takes    = 0;
    reserve_taken = 1'b0;
    head_served   = 1'b0;
    grant_check(pick_take || pick_new, 1'b1, pick_slot, pick_take && (|(pick_vec & head_vec)));
    grant_check(merge_take, 1'b1, merge_slot, |(merge_hit & head_vec));
    grant_check(credit_next.grant, 1'b0, '0, 1'b0);
    grant_check(credit_next.reserve_grant, 1'b0, '0, 1'b1);
    if (mshr_take) begin
      take_mask[mshr_slot] = 1'b1;
      slot_takes++;
    end

    // A completion that needs a slot is delivered only against a credit
    cpl_needs = mshr_port_cpl.valid && (mshr_port_cpl.port == PortId) &&
                ent[mshr_port_cpl.slot].needs_slot && !ent[mshr_port_cpl.slot].has_slot;
    cpl_credit_ok = (credit_held != '0) ||
                    (reserve_held && (reserve_slot == mshr_port_cpl.slot));

    pool_low    = PortReturnSlots;
    pool_second = PortReturnSlots;
    pool_high   = PortReturnSlots;
    for (int s = int'(PortReturnSlots) - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        pool_second = pool_low;
        pool_low    = s;
      end
    end
    for (int unsigned s = 0; s < PortReturnSlots; s++) begin
      if (slot_free[s]) begin
        pool_high = s;
      end
    end
    pool_wrong = 1'b0;
    for (int unsigned k = 1; k <= PortReturnSlots; k++) begin
      pool_wrong |= slot_pool.at_least[k] != (free_slots >= k);
    end
    pool_wrong |= (pool_low < PortReturnSlots) && (int'(slot_pool.low) != pool_low);
    pool_wrong |= (pool_second < PortReturnSlots) && (int'(slot_pool.second) != pool_second);
    pool_wrong |= (pool_high < PortReturnSlots) && (int'(slot_pool.high) != pool_high);
  end

  a_slot_pool :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_wrong)
  else $error("pre-selected return slots disagree with the free slots");

  a_slot_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((take_mask & ~slot_free) == '0) && ($countones(
      take_mask
  ) == slot_takes))
  else $error("return slot granted twice or while held");

  a_slot_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) !reserve_taken)
  else $error("return slot reserve taken");

  a_slots_lent_free :
  assert property (@(posedge clk) disable iff (!rst_n) lent_slots <= free_slots)
  else $error("more return slot credits lent than free slots");

  a_cpl_finds_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_needs |-> cpl_credit_ok && (lent_slots > 0) && mshr_take)
  else $error("tracker completion delivered without a return slot");

  a_recall_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_mshr_cpl_credit.recall |-> !port_mshr_cpl_credit.grant)
  else $error("credit granted and recalled in one cycle");

  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held_slots + free_slots == PortReturnSlots)
  else $error("return slots lost or doubled");

  // ===========================================================================
  // Pipeline inputs
  // ===========================================================================
  a_outcome_issued :
  assert property (@(posedge clk) disable iff (!rst_n) !outcome_stray)
  else $error("outcome for a request that is not issued");

  a_one_data_cpl :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(data_mine))
  else $error("two data completions in one cycle");

  a_mshr_cpl_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_port_cpl.valid && (mshr_port_cpl.port == PortId) |->
      (ent[mshr_port_cpl.slot].state == EntOwned))
  else $error("tracker completion for a request that is not owned");

  a_data_cpl_done :
  assert property (@(posedge clk) disable iff (!rst_n) !data_stray)
  else $error("data completion for a request not waiting for one");

  // ===========================================================================
  // Wakes
  // ===========================================================================
  // A wake is acted on only by an owned entry, so one that finds none is lost
  logic                   wake_mine;
  logic                   wake_owned_now;
  logic                   merge_mine;
  logic [MaxTrackers-1:0] back_trk_q;
  logic [MaxTrackers-1:0] back_trk_now;

  always_comb begin
    wake_mine      = mshr_port_wake.valid && (mshr_port_wake.port == PortId);
    wake_owned_now = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      wake_owned_now |= tag_outcome_t3[b].valid && (tag_outcome_t3[b].src == SrcPort) &&
                        (tag_outcome_t3[b].port == PortId) &&
                        (tag_outcome_t3[b].slot == mshr_port_wake.slot) &&
                        (tag_outcome_t3[b].outcome == OutOwned);
    end
    merge_mine   = mshr_port_merge_wake.valid && mshr_port_merge_wake.ports[PortId];
    back_trk_now = '0;
    for (int unsigned e = 0; e < PortOutstanding; e++) begin
      logic [BankWidth-1:0] bank;
      bank = ent[e].addr[BankWidth-1:0];
      if ((ent[e].state == EntOwned) && mshr_rel_trk[bank].valid &&
          (mshr_rel_trk[bank].trk == ent[e].park_trk) &&
          (mshr_rel_trk[bank].addr == ent[e].addr)) begin
        back_trk_now[ent[e].park_trk] = 1'b1;
      end
    end
  end

  // Trackers whose owned entries went back at the release of their line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_trk_q <= '0;
    end else begin
      back_trk_q <= back_trk_q | back_trk_now;
      if (merge_mine) begin
        back_trk_q[mshr_port_merge_wake.trk] <= back_trk_now[mshr_port_merge_wake.trk];
      end
    end
  end

  a_wake_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_mine |-> (ent[mshr_port_wake.slot].state == EntOwned) || wake_owned_now)
  else $error("wake for an entry that is not owned");

  // An atomic parked on a flush after the done pulse would wait for the next
  // flush, and none can start within two cycles of the pulse
  logic [1:0] flush_done_q;
  logic       park_flush_now;

  always_comb begin
    park_flush_now = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      park_flush_now |= tag_outcome_t3[b].valid && (tag_outcome_t3[b].src == SrcPort) &&
                        (tag_outcome_t3[b].port == PortId) &&
                        (tag_outcome_t3[b].outcome == OutParkFlush);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= '0;
    end else begin
      flush_done_q <= {flush_done_q[0], csr_port_flush_done};
    end
  end

  a_park_flush_woken :
  assert property (@(posedge clk) disable iff (!rst_n) park_flush_now |-> (flush_done_q == '0))
  else $error("atomic parked on a flush that has ended");

  // An atomic that returns data keeps the return slot of its first pick until
  // its line leaves on R, so its replay never waits for a slot and a snoop
  // parked on its tracker never waits for the R channel
  logic atomic_slot_lost;

  always_comb begin
    atomic_slot_lost = 1'b0;
    for (int unsigned e = 0; e < PortOutstanding; e++) begin
      atomic_slot_lost |= (ent[e].kind == OpAtomic) && ent[e].needs_slot && !ent[e].has_slot &&
                          ((ent[e].state inside {EntPresent, EntIssued, EntOwned, EntParkTrk,
                                                 EntParkEvict, EntParkSet, EntParkFlush,
                                                 EntDone}) ||
                           ((ent[e].state == EntWait) && ent[e].replay));
    end
  end

  a_atomic_keeps_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !atomic_slot_lost)
  else $error("atomic that returns data without its return slot");

  // A write or atomic replay that waits in the port while a snoop is parked on
  // its tracker is urgent from the second cycle after the park's T3 outcome,
  // because the port registers the park. A park lasts from its T3 outcome to
  // the release broadcast of the tracker, and a release in the park's own
  // cycle ends it.
  logic       [MaxTrackers-1:0] snoop_parked_q;
  logic       [MaxTrackers-1:0] snoop_seen_q;
  line_addr_t                   snoop_line_q    [MaxTrackers];
  logic       [MaxTrackers-1:0] snoop_park_now;
  logic       [MaxTrackers-1:0] snoop_free_now;
  line_addr_t                   snoop_line_now  [MaxTrackers];
  logic                         replay_not_urgent;

  always_comb begin
    snoop_park_now = '0;
    snoop_free_now = '0;
    snoop_line_now = snoop_line_q;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (snoop_parks_on(tag_outcome_t3[b], tag_outcome_t3[b].trk)) begin
        snoop_park_now[tag_outcome_t3[b].trk] = 1'b1;
        snoop_line_now[tag_outcome_t3[b].trk] = tag_outcome_t3[b].addr;
      end
      if (mshr_rel_trk[b].valid) begin
        snoop_free_now[mshr_rel_trk[b].trk] = 1'b1;
      end
    end
    replay_not_urgent = 1'b0;
    for (int unsigned e = 0; e < PortOutstanding; e++) begin
      replay_not_urgent |= ent[e].replay && (ent[e].kind != OpRead) &&
                           (ent[e].state inside {EntWait, EntPresent}) && !ent[e].urgent &&
                           snoop_seen_q[ent[e].trk] && (snoop_line_q[ent[e].trk] == ent[e].addr);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_parked_q <= '0;
      snoop_seen_q   <= '0;
    end else begin
      snoop_parked_q <= (snoop_parked_q | snoop_park_now) & ~snoop_free_now;
      snoop_seen_q   <= snoop_parked_q & ~snoop_free_now;
    end
  end

  always_ff @(posedge clk) begin
    snoop_line_q <= snoop_line_now;
  end

  a_parked_replay_urgent :
  assert property (@(posedge clk) disable iff (!rst_n) !replay_not_urgent)
  else $error("replay of a tracker with a parked snoop is not urgent");

  a_merge_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_mine |-> (|merge_hit) || back_trk_q[mshr_port_merge_wake.trk] ||
      back_trk_now[mshr_port_merge_wake.trk])
  else $error("merge wake finds no owned entry");

  // ===========================================================================
  // Head report
  // ===========================================================================
  // Each field holds its definition of the cycle before. The head is the
  // owed line that needs a slot with no older such line, and the stall run
  // counts the cycles of RVALID without RREADY up to the current one.
  logic        head_found;
  int unsigned head_count;
  port_slot_t  head_entry;
  logic        head_incomplete;
  entry_vec_t  owed_slot;
  int unsigned r_stall_run;
  int unsigned r_stall_run_q;
  port_head_t  head_due_q;

  always_comb begin
    head_found      = 1'b0;
    head_count      = 0;
    head_entry      = '0;
    head_incomplete = 1'b0;
    for (int unsigned e = 0; e < PortOutstanding; e++) begin
      owed_slot[e] = (ent[e].state != EntIdle) && ent[e].uses_r && !ent[e].r_sent &&
                     ent[e].needs_slot;
    end
    for (int unsigned e = 0; e < PortOutstanding; e++) begin
      if (owed_slot[e] && ((owed_slot & ent_older[e]) == '0)) begin
        head_found      = 1'b1;
        head_count      = head_count + 1;
        head_entry      = port_slot_t'(e);
        head_incomplete = (ent[e].state != EntComplete);
      end
    end
    r_stall_run = (eng_rvalid && !eng_rready) ? r_stall_run_q + 1 : 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_stall_run_q <= 0;
      head_due_q    <= '0;
    end else begin
      r_stall_run_q        <= r_stall_run;
      head_due_q.valid     <= head_found;
      head_due_q.slot      <= head_entry;
      head_due_q.wait_data <= head_incomplete;
      head_due_q.r_held    <= (r_stall_run >= RHeldCycles);
    end
  end

  a_head_single :
  assert property (@(posedge clk) disable iff (!rst_n) head_count <= 1)
  else $error("%0d oldest lines owed on R", head_count);

  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) port_tag_head.valid == head_due_q.valid)
  else $error("head report valid %0d, expected %0d", port_tag_head.valid, head_due_q.valid);

  a_head_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_due_q.valid |-> (port_tag_head.slot == head_due_q.slot))
  else $error("head report names entry %0d, expected %0d", port_tag_head.slot, head_due_q.slot);

  a_head_wait_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_due_q.valid |-> (port_tag_head.wait_data == head_due_q.wait_data))
  else
    $error(
        "head report wait_data %0d, expected %0d", port_tag_head.wait_data, head_due_q.wait_data
    );

  a_head_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) port_tag_head.r_held == head_due_q.r_held)
  else $error("head report r_held %0d, expected %0d", port_tag_head.r_held, head_due_q.r_held);

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind dh_port dh_port_chk #(
    .PortIndex(PortIndex)
) u_port_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .eng_awready        (eng_awready),
    .eng_wready         (eng_wready),
    .eng_w              (eng_w),
    .eng_bvalid         (eng_bvalid),
    .eng_bready         (eng_bready),
    .eng_b              (eng_b),
    .eng_arready        (eng_arready),
    .eng_rvalid         (eng_rvalid),
    .eng_rready         (eng_rready),
    .eng_r              (eng_r),
    .port_arb_req_valid (port_arb_req_valid),
    .port_arb_req       (port_arb_req),
    .port_arb_req_wdata (port_arb_req_wdata),
    .port_arb_req_wstrb (port_arb_req_wstrb),
    .arb_port_req_ready (arb_port_req_ready),
    .tag_outcome_t3     (tag_outcome_t3),
    .data_port_cpl_d4   (data_port_cpl_d4),
    .mshr_port_cpl      (mshr_port_cpl),
    .port_mshr_cpl_credit(port_mshr_cpl_credit),
    .mshr_port_wake     (mshr_port_wake),
    .mshr_port_merge_wake(mshr_port_merge_wake),
    .mshr_rel_trk       (mshr_rel_trk),
    .csr_port_flush_done(csr_port_flush_done),
    .port_tag_head      (port_tag_head),
    .ent                (u_table.ent_q),
    .ent_older          (u_table.older_q),
    .line_busy_vec      (u_table.line_busy_vec),
    .r_live_vec         (u_table.r_live_vec),
    .b_live_vec         (u_table.b_live_vec),
    .slot_free          (u_table.u_slot.slot_free_q),
    .slot_pool          (u_table.u_slot.pool_q),
    .head_vec           (u_table.head_vec),
    .head_wait          (u_table.u_slot.head_wait),
    .slot_stuck         (u_table.u_slot.slot_stuck),
    .keep_owed          (u_table.u_slot.keep_owed),
    .pick_take          (u_table.pick_take),
    .pick_new           (u_table.pick_new),
    .pick_vec           (u_table.pick_vec),
    .pick_slot          (u_table.pick_slot),
    .mshr_take          (u_table.mshr_take),
    .mshr_slot          (u_table.mshr_slot),
    .merge_take         (u_table.merge_take),
    .credit_next        (u_table.u_slot.credit_d),
    .credit_held        (u_table.u_slot.held_q),
    .reserve_held       (u_table.u_slot.reserve_held_q),
    .reserve_slot       (u_table.u_slot.reserve_slot_q),
    .merge_hit          (u_table.merge_hit),
    .merge_slot         (u_table.merge_slot),
    .rd_alloc_valid     (rd_alloc_valid),
    .wr_alloc_valid     (wr_alloc_valid),
    .wr_idx             (table_wr_idx),
    .r_start_valid      (r_start.valid),
    .r_start_idx        (r_start.idx),
    .b_start_valid      (b_start.valid),
    .b_start_idx        (u_table.b_idx),
    .w_handshake        (u_wr.w_handshake),
    .w_burst_end        (u_wr.burst_end),
    .rd_burst_new       (rd_burst_new),
    .wr_burst_new       (wr_burst_new),
    .rd_part_new        (rd_part_new),
    .wr_part_new        (wr_part_new),
    .rd_lines_last      (rd_lines_last),
    .wr_lines_last      (wr_lines_last),
    .held               (u_table.u_link.held_q + dh_port_pkg::held_count_t'(rd_lines_last) +
                         dh_port_pkg::held_count_t'(wr_lines_last)),
    .room               (u_table.u_link.room_q),
    .bursts_both        (rd_burst_new && wr_burst_new),
    .bursts_open        (u_wr.cur_valid_q || u_wr.pend_valid_q || u_rd.busy_q)
);
