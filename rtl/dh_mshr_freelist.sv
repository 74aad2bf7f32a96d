// -----------------------------------------------------------------------------
// dh_mshr_freelist.sv : free tracker ring and per-bank offers
// -----------------------------------------------------------------------------
module dh_mshr_freelist
  import dh_pkg::*;
#(
    parameter int unsigned NumTrackers = DefaultTrackers,
    parameter int unsigned NumFree     = NumBanks + 1,
    parameter int unsigned KeepCycles  = 32,
    parameter int unsigned CountWidth  = unsigned'($clog2(NumTrackers + 1))
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [NumBanks-1:0] take_valid,
    input  trk_idx_t                   take_trk      [NumBanks],
    input  logic        [NumBanks-1:0] op_valid_i,
    input  logic        [NumBanks-1:0] op_credit_i,
    input  logic        [ NumFree-1:0] free_valid,
    input  trk_idx_t                   free_trk      [ NumFree],
    output trk_offer2_t                mshr_tag_offer[NumBanks]
);

  localparam int unsigned PtrWidth = unsigned'($clog2(NumTrackers));
  localparam int unsigned SumWidth = PtrWidth + 4;
  localparam int unsigned SlotDepth = 2;
  localparam int unsigned NumPush = NumFree + NumBanks;

  // ===========================================================================
  // Ring of free tracker indices
  // ===========================================================================
  trk_idx_t ring_q[NumTrackers];
  logic [PtrWidth-1:0] ring_head_q;
  logic [PtrWidth-1:0] ring_tail_q;
  logic [CountWidth-1:0] ring_count_q;

  // Bank offer slots, both offered, slot 0 first
  trk_idx_t slot_q[NumBanks][SlotDepth];
  logic [1:0] slot_count_q[NumBanks];

  logic [NumBanks-1:0] refill_want;
  logic [NumBanks-1:0] refill_grant;
  trk_idx_t refill_trk[NumBanks];
  logic [SumWidth-1:0] pop_total;
  logic [SumWidth-1:0] push_total;
  logic [NumPush-1:0] push_valid;
  trk_idx_t push_trk[NumPush];
  trk_idx_t lane_trk[NumPush];
  logic [PtrWidth-1:0] lane_ptr[NumPush];

  function automatic logic [PtrWidth-1:0] ptr_add(logic [PtrWidth-1:0] ptr,
                                                  logic [SumWidth-1:0] offset);
    logic [SumWidth-1:0] sum;
    sum = SumWidth'(ptr) + offset;
    if (sum >= SumWidth'(NumTrackers)) begin
      sum = sum - SumWidth'(NumTrackers);
    end
    return sum[PtrWidth-1:0];
  endfunction

  // Banks with a credited operation at T1 refill first. A fill returns its
  // credit two cycles before F2, so the tracker reaches the ring while the
  // operation holding that credit is at T1, and this order offers it to that
  // operation's bank at T2 rather than to the lowest bank with room.
  logic [NumBanks-1:0] demand_t1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_t1_q <= '0;
    end else begin
      demand_t1_q <= op_credit_i;
    end
  end

  // An idle tracker in the offer slots of a bank without requests cannot
  // serve a request of another bank. When the ring is empty and a credited
  // request found no offer, banks with no operation at T1, T2 or T3 hand
  // their slot 0 back to the ring, and the hungry bank refills ahead of the
  // rest. An op at T3 may still name slot 0 in its allocation record.
  logic [NumBanks-1:0] busy_t1_q;
  logic [NumBanks-1:0] busy_t2_q;
  logic [NumBanks-1:0] busy_t3_q;
  logic [NumBanks-1:0] hungry_q;
  logic [NumBanks-1:0] starved_q;
  logic [NumBanks-1:0] spill;

  localparam int unsigned KeepWidth = unsigned'($clog2(KeepCycles));
  localparam logic [KeepWidth-1:0] KeepLast = KeepWidth'(KeepCycles - 1);

  logic [KeepWidth-1:0] keep_age_q[NumBanks];
  logic [NumBanks-1:0] keep_lapse;

  // A starved bank keeps what it is given until its next credited operation
  // reaches T1. Its retried requests are out of the pipe between attempts, so
  // it would otherwise hand the index straight back and the banks would trade
  // the last free indices with no allocation. The keep lapses after KeepCycles
  // cycles with an index and no credited operation of its own at T1, because
  // its requests may never again win a credit while other banks are refused.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      spill[b] = ring_count_q == '0 && (|hungry_q) && !starved_q[b] &&
                 slot_count_q[b] != 2'd0 && !busy_t1_q[b] && !busy_t2_q[b] && !busy_t3_q[b];
    end
  end

  // Keep age of a starved bank
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      keep_lapse[b] = starved_q[b] && !demand_t1_q[b] && slot_count_q[b] != 2'd0 &&
                      keep_age_q[b] == KeepLast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        keep_age_q[b] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (!starved_q[b] || demand_t1_q[b] || slot_count_q[b] == 2'd0 || keep_lapse[b]) begin
          keep_age_q[b] <= '0;
        end else begin
          keep_age_q[b] <= keep_age_q[b] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_t1_q <= '0;
      busy_t2_q <= '0;
      busy_t3_q <= '0;
      hungry_q  <= '0;
      starved_q <= '0;
    end else begin
      busy_t1_q <= op_valid_i;
      busy_t2_q <= busy_t1_q;
      busy_t3_q <= busy_t2_q;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        hungry_q[b] <= !refill_grant[b] &&
                       (hungry_q[b] || (demand_t1_q[b] && slot_count_q[b] == 2'd0));
        // An operation refilled in its own T1 cycle finds an offer at T2
        if (demand_t1_q[b]) begin
          starved_q[b] <= slot_count_q[b] == 2'd0 && !refill_grant[b];
        end else if (keep_lapse[b]) begin
          starved_q[b] <= 1'b0;
        end
      end
    end
  end

  // The T3 record names either slot. Both slots are offered, so the slots
  // presented in a cycle already lack every index taken at T3 before it.
  logic [NumBanks-1:0] take_first;
  logic [NumBanks-1:0] take_second;
  logic [1:0] slot_kept[NumBanks];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      take_first[b]  = take_valid[b] && slot_count_q[b] != 2'd0 && take_trk[b] == slot_q[b][0];
      take_second[b] = take_valid[b] && slot_count_q[b] == 2'd2 && take_trk[b] == slot_q[b][1];
      slot_kept[b]   = slot_count_q[b] - 2'(take_first[b] || take_second[b] || spill[b]);
    end
  end

  // Refill picks use registered slot counts and the T3 record. A slot taken
  // at T3 is refilled at once, so a bank allocating every cycle always has
  // a candidate that its previous op did not take.
  always_comb begin
    pop_total = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      refill_want[b]  = slot_count_q[b] < 2'(SlotDepth) || take_first[b] || take_second[b];
      refill_grant[b] = 1'b0;
      refill_trk[b]   = ring_q[ring_head_q];
    end
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (refill_want[b] && ((demand_t1_q[b] || hungry_q[b]) == (pass == 0))) begin
          refill_grant[b] = pop_total < SumWidth'(ring_count_q);
          refill_trk[b]   = ring_q[ptr_add(ring_head_q, pop_total)];
          pop_total       = pop_total + SumWidth'(refill_grant[b]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumFree; k++) begin
      push_valid[k] = free_valid[k];
      push_trk[k]   = free_trk[k];
    end
    for (int unsigned b = 0; b < NumBanks; b++) begin
      push_valid[NumFree+b] = spill[b];
      push_trk[NumFree+b]   = slot_q[b][0];
    end
  end

  // Pushes are packed into lanes, and lane k writes the entry k places past
  // the tail, so the entry decode depends on registers only.
  always_comb begin
    push_total = '0;
    for (int unsigned j = 0; j < NumPush; j++) begin
      lane_trk[j] = '0;
      lane_ptr[j] = ptr_add(ring_tail_q, SumWidth'(j));
    end
    for (int unsigned k = 0; k < NumPush; k++) begin
      for (int unsigned j = 0; j <= k; j++) begin
        if (push_valid[k] && push_total == SumWidth'(j)) begin
          lane_trk[j] = lane_trk[j] | push_trk[k];
        end
      end
      push_total = push_total + SumWidth'(push_valid[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        ring_q[t] <= TrkIdxWidth'(t);
      end
      ring_head_q  <= '0;
      ring_tail_q  <= '0;
      ring_count_q <= CountWidth'(NumTrackers);
    end else begin
      for (int unsigned j = 0; j < NumPush; j++) begin
        if (push_total > SumWidth'(j)) begin
          ring_q[lane_ptr[j]] <= lane_trk[j];
        end
      end
      ring_head_q  <= ptr_add(ring_head_q, pop_total);
      ring_tail_q  <= ptr_add(ring_tail_q, push_total);
      ring_count_q <= CountWidth'(SumWidth'(ring_count_q) + push_total - pop_total);
    end
  end

  // ===========================================================================
  // Bank offer slots
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        slot_q[b][0]    <= '0;
        slot_q[b][1]    <= '0;
        slot_count_q[b] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (take_first[b] || spill[b]) begin
          slot_q[b][0] <= slot_q[b][1];
        end
        if (refill_grant[b]) begin
          if (slot_kept[b] == 2'd0) begin
            slot_q[b][0] <= refill_trk[b];
          end else begin
            slot_q[b][1] <= refill_trk[b];
          end
        end
        slot_count_q[b] <= slot_kept[b] + 2'(refill_grant[b]);
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned s = 0; s < SlotDepth; s++) begin
        mshr_tag_offer[b].cand[s].valid = slot_count_q[b] > 2'(s);
        mshr_tag_offer[b].cand[s].trk   = slot_q[b][s];
      end
    end
  end

endmodule
