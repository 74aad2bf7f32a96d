// -----------------------------------------------------------------------------
// dh_mshr_cam.sv : tracker address search, one key per bank
// -----------------------------------------------------------------------------
module dh_mshr_cam
  import dh_pkg::*;
  import dh_mshr_pkg::*;
#(
    parameter int unsigned NumTrackers = DefaultTrackers,
    parameter int unsigned NumPorts    = DefaultPorts,
    parameter int unsigned NumRelease  = NumBanks + 1,
    parameter int unsigned NumClose    = 3 + NumSettle
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  pipe_op_t                      arb_tag_op_i      [   NumBanks],
    input  trk_alloc_t                    tag_mshr_alloc_t3 [   NumBanks],
    input  trk_merge_t                    tag_mshr_merge_t3 [   NumBanks],
    input  outcome_t                      tag_outcome_t3    [   NumBanks],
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
    input  logic        [NumTrackers-1:0] table_reserve,
    input  logic        [NumTrackers-1:0] table_woken,
    input  logic        [NumTrackers-1:0] table_snoop,
    input  logic        [   NumPorts-1:0] table_merged      [NumTrackers],
    // table edits decided in this cycle
    input  logic        [ NumRelease-1:0] edit_release,
    input  trk_idx_t                      edit_release_trk  [ NumRelease],
    input  logic        [   NumClose-1:0] edit_close,
    input  trk_idx_t                      edit_close_trk    [   NumClose],
    input  logic                          edit_wake,
    input  merge_wake_entry_t             edit_wake_entry,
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

  // Search result as registered at the end of T1
  typedef struct packed {
    logic      hit;
    trk_idx_t  trk;
    trk_kind_e kind;
    logic      go_seen;
    go_state_e go_state;
    logic      accepts;
    logic      primary;
    logic      member;
    logic      woken;
    logic      merged_none;
  } found_t;

  function automatic key_op_t key_op(port_idx_t port, part_idx_t part, op_kind_e kind);
    key_op_t result;
    result.port  = port;
    result.part  = part;
    result.read  = kind == OpRead;
    result.write = kind inside {OpWrite, OpAtomic};
    result.snoop = kind == OpSnoop;
    return result;
  endfunction

  function automatic port_vec_t port_bit(port_idx_t port);
    return port_vec_t'(1) << port;
  endfunction

  // ===========================================================================
  // Key at I
  // ===========================================================================
  logic       [NumBanks-1:0] key_valid_t1_q;
  line_addr_t                key_t1_q      [NumBanks];
  key_op_t                   op_t1_q       [NumBanks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_t1_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        key_valid_t1_q[b] <= arb_tag_op_i[b].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (arb_tag_op_i[b].valid) begin
        key_t1_q[b] <= arb_tag_op_i[b].addr;
        op_t1_q[b]  <= key_op(arb_tag_op_i[b].port, arb_tag_op_i[b].part, arb_tag_op_i[b].kind);
      end
    end
  end

  // ===========================================================================
  // Compare and reduce at T1
  // ===========================================================================
  found_t found_t1[NumBanks];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic      [NumTrackers-1:0] hit_vec;
      logic                        hit;
      trk_idx_t                    trk;
      logic      [  KindWidth-1:0] kind;
      logic      [    GoWidth-1:0] state;
      logic                        go_seen;
      logic                        open;
      logic                        replay;
      logic                        woken;
      logic                        snoop;
      port_vec_t                   merged;
      logic      [PortIdxWidth-1:0] primary_port;
      logic      [PartIdxWidth-1:0] part;
      logic                        class_ok;
      logic                        alloc_here;

      for (int unsigned t = 0; t < NumTrackers; t++) begin
        hit_vec[t] = table_addr_live[t] && table_addr[t] == key_t1_q[b];
      end

      hit          = |hit_vec;
      open         = |(hit_vec & table_merge_open);
      // The read primary of a reserve settle still owns the line
      replay       = |(hit_vec & (table_replay | table_reserve));
      woken        = |(hit_vec & table_woken);
      snoop        = |(hit_vec & table_snoop);
      trk          = '0;
      kind         = '0;
      state        = '0;
      go_seen      = 1'b0;
      merged       = '0;
      primary_port = '0;
      part         = '0;
      for (int unsigned t = 0; t < NumTrackers; t++) begin
        if (hit_vec[t]) begin
          trk          = trk | TrkIdxWidth'(t);
          kind         = kind | KindWidth'(table_kind[t]);
          state        = state | GoWidth'(table_go_state[t]);
          go_seen      = go_seen | table_go_seen[t];
          merged       = merged | table_merged[t];
          primary_port = primary_port | table_port[t];
          part         = part | table_part[t];
        end
      end

      // A GO, merge or snoop park of this cycle is matched once against the
      // tracker found, which keeps their indices off the per-tracker decode.
      if (hit && h2drx_mshr_go.valid && h2drx_mshr_go.trk == trk) begin
        go_seen = 1'b1;
        state   = GoWidth'(h2drx_mshr_go.state);
      end

      if (hit && tag_mshr_merge_t3[b].valid && tag_mshr_merge_t3[b].trk == trk) begin
        merged = merged | port_bit(tag_mshr_merge_t3[b].port);
      end
      if (hit && tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcSnoop &&
          tag_outcome_t3[b].outcome == OutParkTrk && tag_outcome_t3[b].trk == trk) begin
        snoop = 1'b1;
      end

      // Allocation of the op two ahead, also a re-issue on a live tracker
      alloc_here = tag_mshr_alloc_t3[b].valid && tag_mshr_alloc_t3[b].kind != TrkCacheFlush &&
                   tag_mshr_alloc_t3[b].addr == key_t1_q[b];
      if (alloc_here) begin
        hit     = 1'b1;
        trk     = tag_mshr_alloc_t3[b].trk;
        kind    = KindWidth'(tag_mshr_alloc_t3[b].kind);
        state   = GoWidth'(GoI);
        go_seen = 1'b0;
        open    = trk_merges_reads(tag_mshr_alloc_t3[b].kind);
        replay  = 1'b0;
        woken   = 1'b0;
        snoop   = 1'b0;
        merged  = '0;
        part    = tag_mshr_alloc_t3[b].part;
      end

      class_ok = (op_t1_q[b].read && trk_merges_reads(trk_kind_e'(kind))) ||
                 (op_t1_q[b].write && trk_merges_writes(trk_kind_e'(kind)));

      found_t1[b].hit         = key_valid_t1_q[b] && hit;
      found_t1[b].trk         = trk;
      found_t1[b].kind        = trk_kind_e'(kind);
      found_t1[b].go_seen     = go_seen;
      found_t1[b].go_state    = go_state_e'(state);
      found_t1[b].accepts     = class_ok && open && !snoop && part == op_t1_q[b].part;
      found_t1[b].primary     = replay && primary_port == op_t1_q[b].port;
      found_t1[b].member      = (merged & port_bit(op_t1_q[b].port)) != '0;
      found_t1[b].woken       = woken;
      found_t1[b].merged_none = merged == '0;
    end
  end

  found_t  found_t2_q[NumBanks];
  key_op_t op_t2_q   [NumBanks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        found_t2_q[b] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        found_t2_q[b].hit <= found_t1[b].hit;
        if (key_valid_t1_q[b]) begin
          found_t2_q[b] <= found_t1[b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (key_valid_t1_q[b]) begin
        op_t2_q[b] <= op_t1_q[b];
      end
    end
  end

  // ===========================================================================
  // Table edits of the T1 cycle
  // ===========================================================================
  // Releases, completions, settles and wake pops are decided inside the unit
  // through row selects, too late for the T1 reduce. Their records are
  // registered and compared with the registered tracker index at T2.
  logic              [NumRelease-1:0] release_q;
  trk_idx_t                           release_trk_q[NumRelease];
  logic              [  NumClose-1:0] close_q;
  trk_idx_t                           close_trk_q  [  NumClose];
  logic                               wake_q;
  merge_wake_entry_t                  wake_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
      close_q   <= '0;
      wake_q    <= '0;
    end else begin
      release_q <= edit_release;
      close_q   <= edit_close;
      wake_q    <= edit_wake;
    end
  end

  always_ff @(posedge clk) begin
    wake_entry_q <= edit_wake_entry;
    for (int unsigned k = 0; k < NumRelease; k++) begin
      release_trk_q[k] <= edit_release_trk[k];
    end
    for (int unsigned k = 0; k < NumClose; k++) begin
      close_trk_q[k] <= edit_close_trk[k];
    end
  end

  // ===========================================================================
  // T2 result
  // ===========================================================================
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      found_t found;
      logic   released;
      logic   closed;
      logic   woken_now;
      logic   sent_back;

      found    = found_t2_q[b];
      released = 1'b0;
      closed   = 1'b0;
      for (int unsigned k = 0; k < NumRelease; k++) begin
        released = released || (release_q[k] && release_trk_q[k] == found.trk);
      end
      for (int unsigned k = 0; k < NumClose; k++) begin
        closed = closed || (close_q[k] && close_trk_q[k] == found.trk);
      end
      woken_now = wake_q && !wake_entry_q.retry && !wake_entry_q.primary &&
                  wake_entry_q.trk == found.trk;
      sent_back = wake_q && wake_entry_q.retry && wake_entry_q.trk == found.trk &&
                  wake_entry_q.ports[op_t2_q[b].port];

      mshr_tag_lookup_t2[b].hit           = found.hit && !released;
      mshr_tag_lookup_t2[b].trk           = found.trk;
      mshr_tag_lookup_t2[b].kind          = found.kind;
      mshr_tag_lookup_t2[b].go_seen       = found.go_seen;
      mshr_tag_lookup_t2[b].go_state      = found.go_state;
      mshr_tag_lookup_t2[b].accepts_merge = found.hit && !released && !closed && found.accepts;

      mshr_tag_member_t2[b].own  = found.hit && !released && !closed &&
                                   (found.primary || (found.member && (found.woken || woken_now) && !sent_back));
      mshr_tag_member_t2[b].last = found.primary && found.merged_none;
    end
  end

endmodule
