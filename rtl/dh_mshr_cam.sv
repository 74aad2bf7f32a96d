// -----------------------------------------------------------------------------
// dh_mshr_cam.sv : tracker address search, one key per bank
// -----------------------------------------------------------------------------
module dh_mshr_cam
  import dh_pkg::*;
  import dh_mshr_pkg::*;
#(
    parameter int unsigned NumTrackers = DefaultTrackers,
    parameter int unsigned NumPorts    = DefaultPorts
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
    input  port_idx_t                     table_port        [NumTrackers],
    input  part_idx_t                     table_part        [NumTrackers],
    input  logic        [NumTrackers-1:0] table_merge_open,
    input  logic        [NumTrackers-1:0] table_replay,
    input  logic        [NumTrackers-1:0] table_woken,
    input  logic        [NumTrackers-1:0] table_snoop,
    input  logic        [   NumPorts-1:0] table_merged      [NumTrackers],
    output trk_lookup_t                   mshr_tag_lookup_t2[   NumBanks],
    output trk_member_t                   mshr_tag_member_t2[   NumBanks]
);

  localparam int unsigned KindWidth = $bits(trk_kind_e);
  localparam int unsigned GoWidth = $bits(go_state_e);

  typedef logic [NumPorts-1:0] port_vec_t;

  typedef struct packed {
    port_idx_t port;
    part_idx_t part;
    logic      read;
    logic      write;
    logic      snoop;
  } key_op_t;

  function automatic key_op_t key_op(port_idx_t port, part_idx_t part, op_kind_e kind);
    key_op_t result;
    result.port  = port;
    result.part  = part;
    result.read  = kind == OpRead;
    result.write = kind inside {OpWrite, OpAtomic};
    result.snoop = kind == OpSnoop;
    return result;
  endfunction

  // ===========================================================================
  // Key at I, compare at T1
  // ===========================================================================
  logic       [   NumBanks-1:0] key_valid_t1_q;
  line_addr_t                   key_t1_q       [NumBanks];
  logic       [   NumBanks-1:0] key_valid_t2_q;
  line_addr_t                   key_t2_q       [NumBanks];
  key_op_t                      op_t1_q        [NumBanks];
  key_op_t                      op_t2_q        [NumBanks];
  logic       [NumTrackers-1:0] match_t1       [NumBanks];
  logic       [NumTrackers-1:0] match_t2_q     [NumBanks];

  // Allocation made in the previous T2, missing from the T1 compare
  logic       [   NumBanks-1:0] recent_valid_q;
  trk_idx_t                     recent_trk_q   [NumBanks];
  line_addr_t                   recent_addr_q  [NumBanks];
  trk_kind_e                    recent_kind_q  [NumBanks];
  part_idx_t                    recent_part_q  [NumBanks];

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
        op_t1_q[b]  <= key_op(arb_tag_op_i[b].port, arb_tag_op_i[b].part, arb_tag_op_i[b].kind);
      end
      if (key_valid_t1_q[b]) begin
        key_t2_q[b]   <= key_t1_q[b];
        op_t2_q[b]    <= op_t1_q[b];
        match_t2_q[b] <= match_t1[b];
      end
      if (tag_mshr_alloc_t2[b].valid) begin
        recent_trk_q[b]  <= tag_mshr_alloc_t2[b].trk;
        recent_addr_q[b] <= tag_mshr_alloc_t2[b].addr;
        recent_kind_q[b] <= tag_mshr_alloc_t2[b].kind;
        recent_part_q[b] <= tag_mshr_alloc_t2[b].part;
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
  // release decided in this cycle shows from the next one, and its broadcast
  // leaves no earlier, so a park decided now is always followed by a wake.
  trk_lookup_t lookup_base[NumBanks];
  logic [NumTrackers-1:0] hit_vec_t2[NumBanks];
  logic [NumBanks-1:0] recent_hit_t2;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      hit_vec_t2[b]    = match_t2_q[b] & table_addr_live;
      recent_hit_t2[b] = recent_valid_q[b] && recent_addr_q[b] == key_t2_q[b];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic     [NumTrackers-1:0] hit_vec;
      logic                       recent_hit;
      trk_idx_t                   trk;
      logic     [  KindWidth-1:0] kind;
      logic     [    GoWidth-1:0] state;
      logic                       go_seen;
      logic                       go_here;

      hit_vec    = hit_vec_t2[b];
      recent_hit = recent_hit_t2[b];
      trk        = '0;
      kind       = '0;
      state      = '0;
      go_seen    = 1'b0;
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        if (hit_vec[t]) begin
          trk     = trk | TrkIdxWidth'(t);
          kind    = kind | KindWidth'(table_kind[t]);
          state   = state | GoWidth'(table_go_state[t]);
          go_seen = go_seen | table_go_seen[t];
        end
      end

      // A GO of this cycle is matched once against the tracker found, which
      // keeps the late GO index off the per-tracker decode.
      go_here = h2drx_mshr_go.valid && |hit_vec && h2drx_mshr_go.trk == trk;
      if (go_here) begin
        go_seen = 1'b1;
        state   = GoWidth'(h2drx_mshr_go.state);
      end

      lookup_base[b].hit           = key_valid_t2_q[b] && (recent_hit || |hit_vec);
      lookup_base[b].trk           = recent_hit ? recent_trk_q[b] : trk;
      lookup_base[b].kind          = recent_hit ? recent_kind_q[b] : trk_kind_e'(kind);
      lookup_base[b].go_seen       = recent_hit ? 1'b0 : go_seen;
      lookup_base[b].go_state      = recent_hit ? GoI : go_state_e'(state);
      lookup_base[b].accepts_merge = 1'b0;
    end
  end

  // ===========================================================================
  // Snoop park record
  // ===========================================================================
  // The tag bank parks a snoop on the tracker it finds when that tracker has
  // a cacheable GO. The same rule is applied to the search result here and
  // registered, so the merge view of the next operation never waits on the
  // T3 outcome input, whose per-tracker fanout is large. The checker compares
  // the record with the outcome.
  logic     [NumBanks-1:0] park_t2;
  logic     [NumBanks-1:0] park_valid_t3_q;
  trk_idx_t                park_trk_t3_q  [NumBanks];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      park_t2[b] = key_valid_t2_q[b] && op_t2_q[b].snoop && lookup_base[b].hit &&
                   lookup_base[b].go_seen && lookup_base[b].go_state inside {GoS, GoE, GoM};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_t3_q <= '0;
    end else begin
      park_valid_t3_q <= park_t2;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (park_t2[b]) begin
        park_trk_t3_q[b] <= lookup_base[b].trk;
      end
    end
  end

  // ===========================================================================
  // Merge and replay view of the tracker found
  // ===========================================================================
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic     [NumTrackers-1:0] hit_vec;
      logic                       recent_hit;
      logic                       open;
      logic                       replay;
      logic                       woken;
      logic                       snoop;
      port_vec_t                  merged;
      port_vec_t                  op_bit;
      logic     [PortIdxWidth-1:0] primary_port;
      logic     [PartIdxWidth-1:0] part;
      trk_idx_t                   trk;
      trk_kind_e                  kind;
      logic                       snoop_now;
      logic                       class_ok;
      logic                       primary;
      logic                       member;

      hit_vec      = hit_vec_t2[b];
      recent_hit   = recent_hit_t2[b];
      open         = |(hit_vec & table_merge_open);
      replay       = |(hit_vec & table_replay);
      woken        = |(hit_vec & table_woken);
      snoop        = |(hit_vec & table_snoop);
      merged       = '0;
      primary_port = '0;
      part         = '0;
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        if (hit_vec[t]) begin
          merged       = merged | table_merged[t];
          primary_port = primary_port | table_port[t];
          part         = part | table_part[t];
        end
      end
      if (recent_hit) begin
        part = recent_part_q[b];
      end
      trk  = lookup_base[b].trk;
      kind = lookup_base[b].kind;

      // A snoop parked by the previous operation of this bank is at T3 now and
      // reaches the table at the next edge, so its tracker is compared here.
      snoop_now = snoop || (park_valid_t3_q[b] && park_trk_t3_q[b] == trk);
      op_bit    = port_vec_t'(1) << op_t2_q[b].port;

      class_ok = (op_t2_q[b].read && trk_merges_reads(kind)) ||
                 (op_t2_q[b].write && trk_merges_writes(kind));
      mshr_tag_lookup_t2[b] = lookup_base[b];
      mshr_tag_lookup_t2[b].accepts_merge = lookup_base[b].hit && class_ok &&
          (recent_hit || (open && !snoop_now)) && part == op_t2_q[b].part;

      primary = !recent_hit && replay && primary_port == op_t2_q[b].port;
      member  = !recent_hit && woken && ((merged & op_bit) != '0);
      // With merged requests the line stays pending until the tracker settles
      mshr_tag_member_t2[b].own  = lookup_base[b].hit && (primary || member);
      mshr_tag_member_t2[b].last = primary && merged == '0;
    end
  end

endmodule
