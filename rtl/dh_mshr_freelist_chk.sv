// -----------------------------------------------------------------------------
// dh_mshr_freelist_chk.sv : assertions for the tracker free list
// -----------------------------------------------------------------------------
module dh_mshr_freelist_chk
  import dh_pkg::*;
#(
    parameter int unsigned NumTrackers = DefaultTrackers,
    parameter int unsigned NumFree     = NumBanks + 1,
    parameter int unsigned KeepCycles  = 32,
    parameter int unsigned CountWidth  = unsigned'($clog2(NumTrackers + 1)),
    parameter int unsigned PtrWidth    = unsigned'($clog2(NumTrackers))
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic       [NumBanks-1:0] take_valid,
    input trk_idx_t                  take_trk      [  NumBanks],
    input logic       [NumBanks-1:0] op_valid_i,
    input logic       [NumBanks-1:0] demand_t1_q,
    input logic       [NumBanks-1:0] starved_q,
    input logic       [NumBanks-1:0] hungry_q,
    input logic       [NumBanks-1:0] spill,
    input logic       [ NumFree-1:0] free_valid,
    input trk_idx_t                  free_trk      [   NumFree],
    input trk_offer2_t               mshr_tag_offer[  NumBanks],
    input trk_idx_t                  ring_q        [NumTrackers],
    input logic       [PtrWidth-1:0] ring_head_q,
    input logic       [PtrWidth-1:0] ring_tail_q,
    input logic     [CountWidth-1:0] ring_count_q,
    input trk_idx_t                  slot_q        [  NumBanks] [2],
    input logic       [         1:0] slot_count_q  [  NumBanks]
);

  // Checks start one cycle after reset. rst_n disables them as well, because
  // this flop holds a random value until the first clock edge under reset.
  logic check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Trackers out of the free list
  // ===========================================================================
  // A T3 record that names no slot is a re-issue of a live tracker
  logic [NumBanks-1:0] taken;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      taken[b] = (take_valid[b] && slot_count_q[b] != 2'd0 && take_trk[b] == slot_q[b][0]) ||
                 (take_valid[b] && slot_count_q[b] == 2'd2 && take_trk[b] == slot_q[b][1]);
    end
  end

  logic [NumTrackers-1:0] out_q;
  logic [   NumBanks-1:0] op_t1_q;
  logic [   NumBanks-1:0] op_t2_q;
  logic [   NumBanks-1:0] op_t3_q;
  logic [   NumBanks-1:0] demand_t2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q   <= '0;
      op_t1_q <= '0;
      op_t2_q <= '0;
      op_t3_q <= '0;
      demand_t2_q <= '0;
    end else begin
      op_t1_q <= op_valid_i;
      demand_t2_q <= demand_t1_q;
      op_t2_q <= op_t1_q;
      op_t3_q <= op_t2_q;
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
  // Copies of each index
  // ===========================================================================
  // An index is held in the ring window, in an offer slot or out. Counting
  // copies per index keeps the check linear in the tracker count.
  logic [           2:0] copies       [NumTrackers];
  logic [CountWidth+2:0] held_total;
  logic                  held_in_range;
  logic                  held_not_out;
  logic                  index_once;
  logic                  ring_tail_ok;

  always_comb begin
    int unsigned position;
    position = int'(ring_head_q) + int'(ring_count_q);
    if (position >= NumTrackers) begin
      position = position - NumTrackers;
    end
    ring_tail_ok = ring_tail_q == PtrWidth'(position);

    for (int unsigned t = 0; t < NumTrackers; t++) begin
      copies[t] = 3'(out_q[t]);
    end
    held_total    = (CountWidth + 3)'(ring_count_q) + (CountWidth + 3)'($countones(out_q));
    held_in_range = 1'b1;
    held_not_out  = 1'b1;
    for (int unsigned j = 0; j < NumTrackers; j++) begin
      position = int'(ring_head_q) + j;
      if (position >= NumTrackers) begin
        position = position - NumTrackers;
      end
      if (j < int'(ring_count_q)) begin
        if (int'(ring_q[position]) < NumTrackers) begin
          copies[PtrWidth'(ring_q[position])] = copies[PtrWidth'(ring_q[position])] + 3'd1;
          held_not_out = held_not_out && !out_q[PtrWidth'(ring_q[position])];
        end else begin
          held_in_range = 1'b0;
        end
      end
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      held_total = held_total + (CountWidth + 3)'(slot_count_q[b]);
      for (int unsigned s = 0; s < 2; s++) begin
        if (int'(slot_count_q[b]) > s) begin
          if (int'(slot_q[b][s]) < NumTrackers) begin
            copies[PtrWidth'(slot_q[b][s])] = copies[PtrWidth'(slot_q[b][s])] + 3'd1;
            held_not_out = held_not_out && !out_q[PtrWidth'(slot_q[b][s])];
          end else begin
            held_in_range = 1'b0;
          end
        end
      end
    end
    index_once = 1'b1;
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      index_once = index_once && (copies[t] == 3'd1);
    end
  end

  // ===========================================================================
  // Inputs
  // ===========================================================================
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_input
    trk_offer2_t offer_q;
    logic        take_q;
    trk_idx_t    take_trk_q;

    always_ff @(posedge clk) begin
      offer_q    <= mshr_tag_offer[b];
      take_q     <= take_valid[b];
      take_trk_q <= take_trk[b];
    end

    a_take_offered :
    assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                     taken[b] |-> op_t3_q[b] &&
                     ((offer_q.cand[0].valid && offer_q.cand[0].trk == take_trk[b]) ||
                      (offer_q.cand[1].valid && offer_q.cand[1].trk == take_trk[b])) &&
                     !(take_q && take_trk_q == take_trk[b]))
    else $error("dh_mshr_freelist: bank %0d took an offer without an op at T3", b);
  end

  for (genvar k = 0; k < NumFree; k++) begin : g_free_input
    trk_idx_t trk;

    assign trk = free_trk[k];

    a_free_out :
    assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                     free_valid[k] |-> int'(trk) < NumTrackers && out_q[PtrWidth'(trk)])
    else $error("dh_mshr_freelist: free of tracker %0d, which is not out", trk);

    for (genvar j = 0; j < k; j++) begin : g_other
      a_free_distinct :
      assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                       free_valid[k] && free_valid[j] |-> free_trk[k] != free_trk[j])
      else $error("dh_mshr_freelist: tracker %0d freed twice in one cycle", trk);
    end
  end

  // ===========================================================================
  // Free list
  // ===========================================================================
  a_ring_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) int'(ring_count_q) <= NumTrackers)
  else $error("dh_mshr_freelist: ring count past the tracker count");

  a_ring_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) ring_tail_ok)
  else $error("dh_mshr_freelist: ring tail does not follow head and count");

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) int'(held_total) == NumTrackers)
  else $error("dh_mshr_freelist: free count does not match the trackers out");

  a_held_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) held_in_range)
  else $error("dh_mshr_freelist: free entry past the tracker count");

  a_held_not_out :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) held_not_out)
  else $error("dh_mshr_freelist: tracker both free and out");

  a_index_once :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q) index_once)
  else $error("dh_mshr_freelist: tracker index lost or held twice");

  // ===========================================================================
  // Offers handed back
  // ===========================================================================
  // Handed-back offers must reach a starved request. Cycles with a hand-back
  // are counted since the last allocation of any bank, and a long run means
  // the banks are trading the free indices among themselves.
  localparam int unsigned SpillRunLimit = 32;
  localparam int unsigned SpillRunWidth = unsigned'($clog2(SpillRunLimit + 2));

  logic [SpillRunWidth-1:0] spill_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_run_q <= '0;
    end else if (|taken) begin
      spill_run_q <= '0;
    end else if ((|spill) && spill_run_q <= SpillRunWidth'(SpillRunLimit)) begin
      spill_run_q <= spill_run_q + 1'b1;
    end
  end

  a_spill_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                   spill_run_q <= SpillRunWidth'(SpillRunLimit))
  else $error("dh_mshr_freelist: offers handed back in %0d cycles with no allocation", spill_run_q);

  // An idle bank holding an index while another bank's credited request has
  // been refused hands it back once the keep of a starved bank lapses. The
  // hand-back takes one cycle per held index.
  localparam int unsigned KeepLimit = KeepCycles + 2;
  localparam int unsigned KeepWaitWidth = unsigned'($clog2(KeepLimit + 2));

  for (genvar b = 0; b < NumBanks; b++) begin : g_keep
    logic                     idle_held;
    logic [KeepWaitWidth-1:0] keep_wait_q;

    assign idle_held = slot_count_q[b] != 2'd0 && ring_count_q == '0 &&
                       (hungry_q & ~(NumBanks'(1) << b)) != '0 &&
                       !op_t1_q[b] && !op_t2_q[b] && !op_t3_q[b];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        keep_wait_q <= '0;
      end else if (!idle_held) begin
        keep_wait_q <= '0;
      end else if (keep_wait_q <= KeepWaitWidth'(KeepLimit)) begin
        keep_wait_q <= keep_wait_q + 1'b1;
      end
    end

    a_keep_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                     keep_wait_q <= KeepWaitWidth'(KeepLimit))
    else
      $error(
          "dh_mshr_freelist: bank %0d held an index %0d cycles while another bank starved",
          b,
          keep_wait_q
      );
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    // A bank is starved only while the credited op that set the flag finds no
    // offer, so the flag cannot outlive an allocation of that op
    a_starved_empty :
    assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                     demand_t2_q[b] && starved_q[b] |-> slot_count_q[b] == 2'd0)
    else $error("dh_mshr_freelist: bank %0d starved with an offer at T2", b);

    a_slot_count_range :
    assert property (@(posedge clk) disable iff (!rst_n || !check_q) slot_count_q[b] <= 2'd2)
    else $error("dh_mshr_freelist: bank %0d holds more than two offers", b);

    for (genvar k = 0; k < 2; k++) begin : g_cand
      logic     offer_valid;
      trk_idx_t offer_trk;

      assign offer_valid = mshr_tag_offer[b].cand[k].valid;
      assign offer_trk   = mshr_tag_offer[b].cand[k].trk;

      a_offer_idle :
      assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                       offer_valid |-> !out_q[PtrWidth'(offer_trk)])
      else $error("dh_mshr_freelist: bank %0d offers tracker %0d, which is out", b, offer_trk);

      for (genvar c = b + 1; c < NumBanks; c++) begin : g_other
        for (genvar j = 0; j < 2; j++) begin : g_cand
          a_offer_distinct :
          assert property (@(posedge clk) disable iff (!rst_n || !check_q)
                           offer_valid && mshr_tag_offer[c].cand[j].valid |->
                           offer_trk != mshr_tag_offer[c].cand[j].trk)
          else $error("dh_mshr_freelist: tracker %0d offered to two banks", offer_trk);
        end
      end
    end
  end

endmodule

bind dh_mshr_freelist dh_mshr_freelist_chk #(
    .NumTrackers(NumTrackers),
    .NumFree    (NumFree),
    .KeepCycles (KeepCycles)
) u_freelist_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .take_valid    (take_valid),
    .take_trk      (take_trk),
    .op_valid_i    (op_valid_i),
    .demand_t1_q   (demand_t1_q),
    .starved_q     (starved_q),
    .hungry_q      (hungry_q),
    .spill         (spill),
    .free_valid    (free_valid),
    .free_trk      (free_trk),
    .mshr_tag_offer(mshr_tag_offer),
    .ring_q        (ring_q),
    .ring_head_q   (ring_head_q),
    .ring_tail_q   (ring_tail_q),
    .ring_count_q  (ring_count_q),
    .slot_q        (slot_q),
    .slot_count_q  (slot_count_q)
);
