// -----------------------------------------------------------------------------
// dh_mshr_cam.sv : tracker address search, one key per bank
// -----------------------------------------------------------------------------
module dh_mshr_cam
  import dh_pkg::*;
#(
    parameter int unsigned NumTrackers = DefaultTrackers
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  pipe_op_t                      arb_tag_op_i      [   NumBanks],
    input  trk_alloc_t                    tag_mshr_alloc_t2 [   NumBanks],
    input  line_addr_t                    table_addr        [NumTrackers],
    input  logic        [NumTrackers-1:0] table_addr_live,
    input  trk_kind_e                     table_kind        [NumTrackers],
    input  logic        [NumTrackers-1:0] table_go_seen,
    input  go_state_e                     table_go_state    [NumTrackers],
    input  trk_go_t                       h2drx_mshr_go,
    output trk_lookup_t                   mshr_tag_lookup_t2[   NumBanks]
);

  // ===========================================================================
  // Key at I, compare at T1
  // ===========================================================================
  logic       [   NumBanks-1:0] key_valid_t1_q;
  line_addr_t                   key_t1_q       [NumBanks];
  logic       [   NumBanks-1:0] key_valid_t2_q;
  line_addr_t                   key_t2_q       [NumBanks];
  logic       [NumTrackers-1:0] match_t1       [NumBanks];
  logic       [NumTrackers-1:0] match_t2_q     [NumBanks];

  // Allocation made in the previous T2, missing from the T1 compare
  logic       [   NumBanks-1:0] recent_valid_q;
  trk_idx_t                     recent_trk_q   [NumBanks];
  line_addr_t                   recent_addr_q  [NumBanks];
  trk_kind_e                    recent_kind_q  [NumBanks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_t1_q <= '0;
      key_valid_t2_q <= '0;
      recent_valid_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        key_valid_t1_q[b] <= arb_tag_op_i[b].valid;
        key_valid_t2_q[b] <= key_valid_t1_q[b];
        recent_valid_q[b] <= tag_mshr_alloc_t2[b].valid &&
                             tag_mshr_alloc_t2[b].kind != TrkCacheFlush;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (arb_tag_op_i[b].valid) begin
        key_t1_q[b] <= arb_tag_op_i[b].addr;
      end
      if (key_valid_t1_q[b]) begin
        key_t2_q[b]   <= key_t1_q[b];
        match_t2_q[b] <= match_t1[b];
      end
      if (tag_mshr_alloc_t2[b].valid) begin
        recent_trk_q[b]  <= tag_mshr_alloc_t2[b].trk;
        recent_addr_q[b] <= tag_mshr_alloc_t2[b].addr;
        recent_kind_q[b] <= tag_mshr_alloc_t2[b].kind;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        match_t1[b][t] = table_addr_live[t] && table_addr[t] == key_t1_q[b];
      end
    end
  end

  // ===========================================================================
  // T2 result with bypass
  // ===========================================================================
  // Releases decided up to the previous cycle are removed by the live mask; a
  // release decided in this cycle shows from the next one, together with its
  // broadcast, so a park decided now is always followed by a wake.
  logic [NumTrackers-1:0] go_now;
  go_state_e go_state_now[NumTrackers];

  always_comb begin
    for (int unsigned t = 0; t < NumTrackers; t++) begin
      go_now[t]       = table_go_seen[t];
      go_state_now[t] = table_go_state[t];
      if (h2drx_mshr_go.valid && h2drx_mshr_go.trk == TrkIdxWidth'(t)) begin
        go_now[t]       = 1'b1;
        go_state_now[t] = h2drx_mshr_go.state;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic     [NumTrackers-1:0] hit_vec;
      logic                       recent_hit;
      trk_idx_t                   trk;
      logic     [            3:0] kind;
      logic     [            2:0] state;
      logic                       go_seen;

      hit_vec    = match_t2_q[b] & table_addr_live;
      recent_hit = recent_valid_q[b] && recent_addr_q[b] == key_t2_q[b];
      trk        = '0;
      kind       = '0;
      state      = '0;
      go_seen    = 1'b0;
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        if (hit_vec[t]) begin
          trk     = trk | TrkIdxWidth'(t);
          kind    = kind | 4'(table_kind[t]);
          state   = state | 3'(go_state_now[t]);
          go_seen = go_seen | go_now[t];
        end
      end

      mshr_tag_lookup_t2[b].hit           = key_valid_t2_q[b] && (recent_hit || |hit_vec);
      mshr_tag_lookup_t2[b].trk           = recent_hit ? recent_trk_q[b] : trk;
      mshr_tag_lookup_t2[b].kind          = recent_hit ? recent_kind_q[b] : trk_kind_e'(kind);
      mshr_tag_lookup_t2[b].go_seen       = recent_hit ? 1'b0 : go_seen;
      mshr_tag_lookup_t2[b].go_state      = recent_hit ? GoI : go_state_e'(state);
      mshr_tag_lookup_t2[b].accepts_merge = 1'b0;
    end
  end

endmodule
