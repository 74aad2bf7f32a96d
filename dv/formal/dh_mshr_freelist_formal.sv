// -----------------------------------------------------------------------------
// dh_mshr_freelist_formal.sv : tracker free list proof wrapper
// -----------------------------------------------------------------------------
module dh_mshr_freelist_formal
  import dh_pkg::*;
#(
    parameter int unsigned NumTrackers = 8,
    parameter int unsigned NumFree     = NumBanks + 1,
    parameter int unsigned KeepCycles  = 32
) (
    input logic                     clk,
    input logic     [NumBanks-1:0] take_valid,
    input trk_idx_t [NumBanks-1:0] take_trk,
    input logic     [NumBanks-1:0] op_valid_i,
    input logic     [NumBanks-1:0] op_credit_i,
    input logic     [ NumFree-1:0] free_valid,
    input trk_idx_t [ NumFree-1:0] free_trk,
    input trk_idx_t                watched
);

  localparam int unsigned CountWidth = unsigned'($clog2(NumTrackers + 1));
  localparam int unsigned PtrWidth = unsigned'($clog2(NumTrackers));
  localparam int unsigned TotalWidth = CountWidth + 3;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic reset_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    reset_q <= 1'b0;
  end

  assign rst_n = !reset_q;

  // ===========================================================================
  // Unit
  // ===========================================================================
  trk_idx_t    free_trk_lane [NumFree];
  trk_idx_t    take_trk_lane [NumBanks];
  trk_offer2_t mshr_tag_offer[NumBanks];

  always_comb begin
    for (int unsigned k = 0; k < NumFree; k++) begin
      free_trk_lane[k] = free_trk[k];
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      take_trk_lane[b] = take_trk[b];
    end
  end

  dh_mshr_freelist #(
      .NumTrackers(NumTrackers),
      .NumFree    (NumFree),
      .KeepCycles (KeepCycles)
  ) u_freelist (
      .clk           (clk),
      .rst_n         (rst_n),
      .take_valid    (take_valid),
      .take_trk      (take_trk_lane),
      .op_valid_i    (op_valid_i),
      .op_credit_i   (op_credit_i),
      .free_valid    (free_valid),
      .free_trk      (free_trk_lane),
      .mshr_tag_offer(mshr_tag_offer)
  );

  // ===========================================================================
  // Trackers out of the free list
  // ===========================================================================
  // out_count counts takes less frees, so the free count check does not
  // depend on the indices being distinct. A T3 record that names no
  // candidate is a re-issue of a tracker that is out, and takes nothing.
  logic        [NumTrackers-1:0] out_q;
  logic        [ TotalWidth-1:0] out_count_q;
  logic        [   NumBanks-1:0] op_t1_q;
  logic        [   NumBanks-1:0] op_t2_q;
  logic        [   NumBanks-1:0] op_t3_q;
  logic        [   NumBanks-1:0] credit_t1_q;
  logic        [   NumBanks-1:0] credit_t2_q;
  logic        [   NumBanks-1:0] credit_t3_q;
  logic        [   NumBanks-1:0] taken;
  logic        [   NumBanks-1:0] take_q;
  trk_idx_t    [   NumBanks-1:0] take_trk_q;
  trk_offer2_t [   NumBanks-1:0] offer_q;

  logic [NumBanks-1:0] take_offered;
  logic [NumBanks-1:0] take_in_slot;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      take_offered[b] = ((offer_q[b].cand[0].valid && take_trk[b] == offer_q[b].cand[0].trk) ||
                         (offer_q[b].cand[1].valid && take_trk[b] == offer_q[b].cand[1].trk)) &&
                        !(take_q[b] && take_trk_q[b] == take_trk[b]);
      take_in_slot[b] = (u_freelist.slot_count_q[b] != 2'd0 &&
                         u_freelist.slot_q[b][0] == take_trk[b]) ||
                        (u_freelist.slot_count_q[b] == 2'd2 &&
                         u_freelist.slot_q[b][1] == take_trk[b]);
      taken[b] = take_valid[b] && take_offered[b];
    end
  end

  always_ff @(posedge clk) begin
    if (reset_q) begin
      out_q       <= '0;
      out_count_q <= '0;
      op_t1_q     <= '0;
      op_t2_q     <= '0;
      op_t3_q     <= '0;
      credit_t1_q <= '0;
      credit_t2_q <= '0;
      credit_t3_q <= '0;
      take_q      <= '0;
      take_trk_q  <= '0;
      offer_q     <= '0;
    end else begin
      op_t1_q     <= op_valid_i;
      op_t2_q     <= op_t1_q;
      op_t3_q     <= op_t2_q;
      credit_t1_q <= op_credit_i;
      credit_t2_q <= credit_t1_q;
      credit_t3_q <= credit_t2_q;
      take_q      <= take_valid;
      take_trk_q  <= take_trk;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        offer_q[b] <= mshr_tag_offer[b];
      end
      out_count_q <= out_count_q + TotalWidth'($countones(
          taken
      )) - TotalWidth'($countones(
          free_valid
      ));
      for (int unsigned k = 0; k < NumFree; k++) begin
        if (free_valid[k]) begin
          out_q[PtrWidth'(free_trk[k])] <= 1'b0;
        end
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (taken[b]) begin
          out_q[PtrWidth'(take_trk[b])] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  // A T3 record belongs to an op at T3 and names a candidate of the previous
  // cycle that the op before it did not take, or a tracker that is out.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_env
    always_comb begin
      if (!reset_q) begin
        a_credit_with_op : assume (!op_credit_i[b] || op_valid_i[b]);
        a_take_range : assume (!take_valid[b] || int'(take_trk[b]) < NumTrackers);
        a_take_offered :
        assume (!take_valid[b] || (op_t3_q[b] && (take_offered[b] ||
            (out_q[PtrWidth'(take_trk[b])] && !take_in_slot[b]))));
      end
    end
  end

  for (genvar k = 0; k < NumFree; k++) begin : g_free_env
    always_comb begin
      if (!reset_q && free_valid[k]) begin
        a_free_in_range : assume (int'(free_trk[k]) < NumTrackers);
        a_free_out : assume (out_q[PtrWidth'(free_trk[k])]);
      end
    end

    for (genvar j = 0; j < k; j++) begin : g_other
      always_comb begin
        if (!reset_q && free_valid[k] && free_valid[j]) begin
          a_free_distinct : assume (free_trk[k] != free_trk[j]);
        end
      end
    end
  end

  // One index, chosen by the solver and then held, stands for every index
  trk_idx_t watched_q;

  always_ff @(posedge clk) begin
    watched_q <= watched;
  end

  always_comb begin
    a_watched_in_range : assume (int'(watched) < NumTrackers);
    if (!reset_q) begin
      a_watched_held : assume (watched == watched_q);
    end
  end

  // ===========================================================================
  // Held indices
  // ===========================================================================
  // An index is held in the ring window, in an offer slot or out. The counts
  // and ranges cover every entry, and the copies are counted for the watched
  // index only, which keeps the induction step small.
  localparam int unsigned NumHeld = NumTrackers + 2 * NumBanks;

  logic     [CountWidth-1:0] ring_count;
  logic     [  PtrWidth-1:0] ring_head;
  logic     [  PtrWidth-1:0] ring_end;
  logic     [TotalWidth-1:0] held_total;
  logic     [   NumHeld-1:0] held_valid;
  trk_idx_t [   NumHeld-1:0] held_trk;
  logic     [TotalWidth-1:0] copies;

  assign ring_count = u_freelist.ring_count_q;
  assign ring_head  = u_freelist.ring_head_q;

  always_comb begin
    logic [PtrWidth:0] position;
    position = {1'b0, ring_head} + (PtrWidth + 1)'(ring_count);
    if (position >= (PtrWidth + 1)'(NumTrackers)) begin
      position = position - (PtrWidth + 1)'(NumTrackers);
    end
    ring_end = position[PtrWidth-1:0];
  end

  always_comb begin
    held_total = TotalWidth'(ring_count) + out_count_q;
    for (int unsigned j = 0; j < NumTrackers; j++) begin
      logic [PtrWidth:0] offset;
      offset = (PtrWidth + 1)'(j + NumTrackers) - (PtrWidth + 1)'(ring_head);
      if (offset >= (PtrWidth + 1)'(NumTrackers)) begin
        offset = offset - (PtrWidth + 1)'(NumTrackers);
      end
      held_valid[j] = offset < (PtrWidth + 1)'(ring_count);
      held_trk[j]   = u_freelist.ring_q[j];
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      held_total = held_total + TotalWidth'(u_freelist.slot_count_q[b]);
      for (int unsigned s = 0; s < 2; s++) begin
        held_valid[NumTrackers+2*b+s] = u_freelist.slot_count_q[b] > 2'(s);
        held_trk[NumTrackers+2*b+s]   = u_freelist.slot_q[b][s];
      end
    end
    copies = TotalWidth'(out_q[PtrWidth'(watched)]);
    for (int unsigned i = 0; i < NumHeld; i++) begin
      copies = copies + TotalWidth'(held_valid[i] && (held_trk[i] == watched));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!reset_q) begin
      a_ring_count_range : assert (ring_count <= CountWidth'(NumTrackers));
      a_ring_tail : assert (u_freelist.ring_tail_q == ring_end);
      a_free_count : assert (held_total == TotalWidth'(NumTrackers));
      a_out_count : assert (TotalWidth'($countones(out_q)) <= out_count_q);
      a_out_count_range : assert (out_count_q <= TotalWidth'(NumTrackers));
      a_busy_t1 : assert (u_freelist.busy_t1_q == op_t1_q);
      a_busy_t2 : assert (u_freelist.busy_t2_q == op_t2_q);
      a_busy_t3 : assert (u_freelist.busy_t3_q == op_t3_q);
      a_demand_t1 : assert (u_freelist.demand_t1_q == credit_t1_q);
      a_index_once : assert (copies == TotalWidth'(1));
    end
  end

  for (genvar i = 0; i < NumHeld; i++) begin : g_held
    always_comb begin
      if (!reset_q && held_valid[i]) begin
        a_held_in_range : assert (held_trk[i] < TrkIdxWidth'(NumTrackers));
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    always_comb begin
      if (!reset_q) begin
        a_slot_count_range : assert (u_freelist.slot_count_q[b] <= 2'd2);
      end
    end

    // A bank is starved only while the credited op that found it empty is
    // refused. The op at T2 that set the flag sees no offer, and an op that
    // allocates at T3 with no credited op behind it leaves the bank unstarved,
    // so an index refilled into the bank later can be handed back.
    always_comb begin
      if (!reset_q) begin
        if (credit_t2_q[b] && u_freelist.starved_q[b]) begin
          a_starved_empty : assert (u_freelist.slot_count_q[b] == 2'd0);
        end
        if (credit_t3_q[b] && taken[b] && !credit_t2_q[b]) begin
          a_starved_served : assert (!u_freelist.starved_q[b]);
        end
      end
    end

    // Cycles an idle bank holds an index while the ring is empty and another
    // bank is refused. A starved bank counts them in its keep age, and once
    // unstarved it hands back one index per cycle with no refill.
    localparam int unsigned KeepWaitWidth = unsigned'($clog2(KeepCycles + 4));

    logic                     idle_held;
    logic [KeepWaitWidth-1:0] keep_wait_q;

    assign idle_held = u_freelist.slot_count_q[b] != 2'd0 && ring_count == '0 &&
                       (u_freelist.hungry_q & ~(NumBanks'(1) << b)) != '0 &&
                       !op_t1_q[b] && !op_t2_q[b] && !op_t3_q[b];

    always_ff @(posedge clk) begin
      if (reset_q || !idle_held) begin
        keep_wait_q <= '0;
      end else if (keep_wait_q <= KeepWaitWidth'(KeepCycles + 2)) begin
        keep_wait_q <= keep_wait_q + 1'b1;
      end
    end

    always_comb begin
      if (!reset_q) begin
        a_keep_bound : assert (keep_wait_q <= KeepWaitWidth'(KeepCycles + 2));
        a_keep_slots :
        assert ((KeepWaitWidth + 1)'(keep_wait_q) + (KeepWaitWidth + 1)'(u_freelist.slot_count_q[b])
                <= (KeepWaitWidth + 1)'(KeepCycles + 2));
        if (u_freelist.starved_q[b]) begin
          a_keep_age : assert (KeepWaitWidth'(u_freelist.keep_age_q[b]) >= keep_wait_q);
        end
      end
    end

    for (genvar k = 0; k < 2; k++) begin : g_cand
      logic offers_watched;
      logic kept;

      assign offers_watched = mshr_tag_offer[b].cand[k].valid &&
                              (mshr_tag_offer[b].cand[k].trk == watched);

      // A candidate of the previous cycle that the op at T3 may still take
      // has stayed in the slots
      assign kept = (u_freelist.slot_count_q[b] != 2'd0 &&
                     u_freelist.slot_q[b][0] == offer_q[b].cand[k].trk) ||
                    (u_freelist.slot_count_q[b] == 2'd2 &&
                     u_freelist.slot_q[b][1] == offer_q[b].cand[k].trk);

      always_comb begin
        if (!reset_q) begin
          if (offers_watched) begin
            a_offer_idle : assert (!out_q[PtrWidth'(watched)]);
          end
          if (op_t3_q[b] && offer_q[b].cand[k].valid &&
              !(take_q[b] && take_trk_q[b] == offer_q[b].cand[k].trk)) begin
            a_offer_kept : assert (kept);
          end
        end
      end

      for (genvar c = b + 1; c < NumBanks; c++) begin : g_other
        for (genvar j = 0; j < 2; j++) begin : g_cand
          always_comb begin
            if (!reset_q && offers_watched && mshr_tag_offer[c].cand[j].valid) begin
              a_offer_distinct : assert (mshr_tag_offer[c].cand[j].trk != watched);
            end
          end
        end
      end
    end
  end

endmodule
