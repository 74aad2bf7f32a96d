// -----------------------------------------------------------------------------
// dh_mshr_freelist_formal.sv : tracker free list proof wrapper
// -----------------------------------------------------------------------------
module dh_mshr_freelist_formal
  import dh_pkg::*;
#(
    parameter int unsigned NumTrackers = 8,
    parameter int unsigned NumFree     = NumBanks + 1
) (
    input logic                     clk,
    input logic     [NumBanks-1:0] offer_taken,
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
  trk_idx_t   free_trk_lane [NumFree];
  trk_offer_t mshr_tag_offer[NumBanks];

  always_comb begin
    for (int unsigned k = 0; k < NumFree; k++) begin
      free_trk_lane[k] = free_trk[k];
    end
  end

  dh_mshr_freelist #(
      .NumTrackers(NumTrackers),
      .NumFree    (NumFree)
  ) u_freelist (
      .clk           (clk),
      .rst_n         (rst_n),
      .offer_taken   (offer_taken),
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
  // depend on the indices being distinct.
  logic [NumTrackers-1:0] out_q;
  logic [ TotalWidth-1:0] out_count_q;
  logic [   NumBanks-1:0] op_t1_q;
  logic [   NumBanks-1:0] op_t2_q;

  always_ff @(posedge clk) begin
    if (reset_q) begin
      out_q       <= '0;
      out_count_q <= '0;
      op_t1_q     <= '0;
      op_t2_q     <= '0;
    end else begin
      op_t1_q     <= op_valid_i;
      op_t2_q     <= op_t1_q;
      out_count_q <= out_count_q + TotalWidth'($countones(offer_taken)) -
                     TotalWidth'($countones(free_valid));
      for (int unsigned k = 0; k < NumFree; k++) begin
        if (free_valid[k]) begin
          out_q[PtrWidth'(free_trk[k])] <= 1'b0;
        end
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (offer_taken[b]) begin
          out_q[PtrWidth'(mshr_tag_offer[b].trk)] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  // An allocation takes the offer of an op at T2, as dh_mshr forms
  // offer_taken, and only trackers that are out come back.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_env
    always_comb begin
      if (!reset_q) begin
        a_credit_with_op : assume (!op_credit_i[b] || op_valid_i[b]);
        a_take_offered : assume (!offer_taken[b] || (mshr_tag_offer[b].valid && op_t2_q[b]));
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
    logic offers_watched;

    assign offers_watched = mshr_tag_offer[b].valid && (mshr_tag_offer[b].trk == watched);

    always_comb begin
      if (!reset_q) begin
        a_slot_count_range : assert (u_freelist.slot_count_q[b] <= 2'd2);
        if (offers_watched) begin
          a_offer_idle : assert (!out_q[PtrWidth'(watched)]);
        end
      end
    end

    for (genvar c = b + 1; c < NumBanks; c++) begin : g_other
      always_comb begin
        if (!reset_q && offers_watched && mshr_tag_offer[c].valid) begin
          a_offer_distinct : assert (mshr_tag_offer[c].trk != watched);
        end
      end
    end
  end

endmodule
