// -----------------------------------------------------------------------------
// dh_evict_cam.sv : eviction entry address search per bank
// -----------------------------------------------------------------------------
module dh_evict_cam
  import dh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // search key at I
    input pipe_op_t arb_tag_op_i[NumBanks],

    // entry table
    input logic       entry_live    [NumEvictEntries],
    input line_addr_t entry_addr    [NumEvictEntries],
    input logic       entry_go_seen [NumEvictEntries],
    input mesi_e      entry_state   [NumEvictEntries],
    input logic       entry_fwd_done[NumEvictEntries],

    // allocations at T2, bypassed to the next op
    input evict_alloc_t tag_evict_alloc_t2[NumBanks],

    // result at T2
    output evict_lookup_t evict_tag_lookup_t2[NumBanks],
    output logic          cam_op_t1          [NumBanks],
    output logic          cam_op_t2          [NumBanks]
);

  typedef logic [NumEvictEntries-1:0] entry_vec_t;

  // ===========================================================================
  // Key pipeline
  // ===========================================================================
  logic         op_valid_t1_q[NumBanks];
  logic         op_valid_t2_q[NumBanks];
  line_addr_t   key_t1_q     [NumBanks];
  line_addr_t   key_t2_q     [NumBanks];
  entry_vec_t   match_t2_q   [NumBanks];
  evict_alloc_t alloc_q      [NumBanks];
  entry_vec_t   match_t1     [NumBanks];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned e = 0; e < NumEvictEntries; e++) begin
        match_t1[b][e] = entry_live[e] && entry_addr[e] == key_t1_q[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        op_valid_t1_q[b] <= 1'b0;
        op_valid_t2_q[b] <= 1'b0;
        match_t2_q[b]    <= '0;
        alloc_q[b]       <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        op_valid_t1_q[b] <= arb_tag_op_i[b].valid;
        op_valid_t2_q[b] <= op_valid_t1_q[b];
        match_t2_q[b]    <= match_t1[b];
        alloc_q[b]       <= tag_evict_alloc_t2[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (arb_tag_op_i[b].valid) begin
        key_t1_q[b] <= arb_tag_op_i[b].addr;
      end
      if (op_valid_t1_q[b]) begin
        key_t2_q[b] <= key_t1_q[b];
      end
    end
  end

  assign cam_op_t1 = op_valid_t1_q;
  assign cam_op_t2 = op_valid_t2_q;

  // ===========================================================================
  // T2 result
  // ===========================================================================
  // An entry allocated in the T1 cycle missed the compare, and its old match
  // bit is stale; a release since T1 has cleared the live bit.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      entry_vec_t hit_vec;
      entry_vec_t alloc_vec;
      alloc_vec = '0;
      if (alloc_q[b].valid) begin
        alloc_vec[alloc_q[b].evict] = 1'b1;
      end
      hit_vec = '0;
      for (int unsigned e = 0; e < NumEvictEntries; e++) begin
        hit_vec[e] = op_valid_t2_q[b] && entry_live[e] &&
                     (alloc_vec[e] ? alloc_q[b].addr == key_t2_q[b] : match_t2_q[b][e]);
      end

      evict_tag_lookup_t2[b] = '0;
      for (int unsigned e = 0; e < NumEvictEntries; e++) begin
        if (hit_vec[e]) begin
          evict_tag_lookup_t2[b].hit      = 1'b1;
          evict_tag_lookup_t2[b].evict    = evict_idx_t'(e);
          evict_tag_lookup_t2[b].go_seen  = entry_go_seen[e];
          evict_tag_lookup_t2[b].state    = entry_state[e];
          evict_tag_lookup_t2[b].fwd_done = entry_fwd_done[e];
        end
      end
    end
  end

endmodule
