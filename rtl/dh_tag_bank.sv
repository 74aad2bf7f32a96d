// -----------------------------------------------------------------------------
// dh_tag_bank.sv : one bank's tag pipeline, I to T2
// -----------------------------------------------------------------------------
module dh_tag_bank
  import dh_pkg::*;
#(
    parameter int unsigned NumPartitions = DefaultPartitions,
    parameter int unsigned CapacityKib   = DefaultCapacityKib,
    parameter int unsigned BankIndex     = 0
) (
    input  logic          clk,
    input  logic          rst_n,
    input  pipe_op_t      arb_tag_op_i,
    input  part_cfg_t     csr_tag_part_cfg    [NumPartitions],
    input  logic          csr_tag_flush_hold,
    input  line_addr_t    csr_tag_flush_addr,
    input  trk_lookup_t   mshr_tag_lookup_t2,
    input  trk_member_t   mshr_tag_member_t2,
    input  trk_offer2_t   mshr_tag_offer,
    input  evict_lookup_t evict_tag_lookup_t2,
    input  evict_offer2_t evict_tag_offer,
    input  pull_offer2_t  evict_tag_pull_offer,
    input  fill_state_t   mshr_tag_fill_f2,
    input  port_head_t    port_tag_head       [MaxPorts],
    output data_op_t      tag_data_op_t2,
    output trk_alloc_t    tag_mshr_alloc_t3,
    output trk_merge_t    tag_mshr_merge_t3,
    output evict_alloc_t  tag_evict_alloc_t3,
    output evict_snoop_t  tag_evict_snoop_t3,
    output outcome_t      tag_outcome_t3,
    output perf_event_t   tag_csr_perf_t3
);

  localparam int unsigned SetsPerBank = sets_per_bank(CapacityKib);
  localparam int unsigned SetWidth = $clog2(SetsPerBank);
  localparam int unsigned TagWidth = LineAddrWidth - BankWidth - SetWidth;
  localparam int unsigned EntryWidth = TagWidth + PartIdxWidth + PortIdxWidth;
  localparam int unsigned RowWidth = NumWays * EntryWidth;
  localparam int unsigned BusyDepth = 4;
  localparam int unsigned PartSelWidth = (NumPartitions > 1) ? $clog2(NumPartitions) : 1;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SetWidth-1:0] set_t;

  // Row of per-set state kept in flops
  typedef struct packed {
    mesi_e [NumWays-1:0] state;
    way_mask_t           pend;
    way_mask_t           kept;
    logic [6:0]          plru;
  } row_t;

  // Tag write of an op past T2, patched into the RAM reads that missed it.
  // port is the allocating request's, which is the port a kept way waits for.
  typedef struct packed {
    set_t      set;
    logic      tag_we;
    way_idx_t  tag_way;
    tag_t      tag;
    part_idx_t part;
    port_idx_t port;
  } ahead_t;

  typedef struct packed {
    set_t     set;
    way_idx_t way;
  } busy_t;

  // Merge classes of a tracker
  function automatic logic trk_merges_reads(trk_kind_e kind);
    return kind inside {TrkRdShared, TrkRdAny, TrkRdOwn, TrkRdOwnNoData};
  endfunction

  function automatic logic trk_merges_writes(trk_kind_e kind);
    return kind inside {TrkRdOwn, TrkRdOwnNoData};
  endfunction

  // Fill lane write of one way. A way turns kept only while it is still
  // pending and valid, so a read that was served before its settle, or a
  // line a snoop took, leaves no stale bit.
  function automatic logic fill_kept_next(logic was_pend, logic was_kept, mesi_e state,
                                          logic make_kept);
    return (make_kept ? was_pend : was_kept) && (state != MesiI);
  endfunction

  // valid and set were matched by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic row_t fill_apply(row_t row, fill_state_t fill);
    row_t result;
    result = row;
    if (!fill.pending_only) begin
      result.state[fill.way] = fill.state;
    end
    result.pend[fill.way] = fill.keep;
    result.kept[fill.way] = fill_kept_next(
        row.pend[fill.way], row.kept[fill.way], result.state[fill.way], fill.kept
    );
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // I stage
  // ===========================================================================
  logic                ahead_valid_q;
  ahead_t              ahead_q;
  way_mask_t           ahead_way_hot_q;
  logic [RowWidth-1:0] ram_rdata;
  logic                ram_we;
  logic [RowWidth-1:0] ram_wdata;
  logic [RowWidth-1:0] ram_wmask;
  set_t                i_set;

  assign i_set = (arb_tag_op_i.kind == OpFlushWay) ? set_t'(arb_tag_op_i.flush_set) :
                 arb_tag_op_i.addr[BankWidth+:SetWidth];

  // The tag write of T2 is applied one cycle later from the ahead record, so
  // the write mask comes from its own flops and never from the T2 decision.
  always_comb begin
    ram_we    = ahead_valid_q && ahead_q.tag_we;
    ram_wdata = {NumWays{ahead_q.port, ahead_q.part, ahead_q.tag}};
    for (int w = 0; w < NumWays; w++) begin
      ram_wmask[w*EntryWidth+:EntryWidth] = {EntryWidth{ahead_way_hot_q[w]}};
    end
  end

  dh_ram_1r1w #(
      .Depth(SetsPerBank),
      .Width(RowWidth)
  ) u_tag_ram (
      .clk  (clk),
      .re   (arb_tag_op_i.valid),
      .raddr(i_set),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ahead_q.set),
      .wdata(ram_wdata),
      .wmask(ram_wmask)
  );

  logic     t1_valid_q;
  pipe_op_t t1_op_q;
  set_t     t1_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= arb_tag_op_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_tag_op_i.valid) begin
      t1_op_q  <= arb_tag_op_i;
      t1_set_q <= i_set;
    end
  end

  // ===========================================================================
  // Fill lane register
  // ===========================================================================
  // The F2 state update takes effect one cycle after F2. The tracker keeps the
  // address in its search through F2, so an op on that line parks on it.
  // Set and way are decoded here to start the state-row enables from flops.
  fill_state_t            fill_q;
  logic [SetsPerBank-1:0] fill_set_hot_q;
  way_mask_t              fill_way_hot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q         <= '0;
      fill_set_hot_q <= '0;
      fill_way_hot_q <= '0;
    end else begin
      fill_q <= mshr_tag_fill_f2;
      for (int s = 0; s < SetsPerBank; s++) begin
        fill_set_hot_q[s] <= mshr_tag_fill_f2.valid && (set_t'(mshr_tag_fill_f2.set) == set_t'(s));
      end
      for (int w = 0; w < NumWays; w++) begin
        fill_way_hot_q[w] <= (mshr_tag_fill_f2.way == way_idx_t'(w));
      end
    end
  end

  // ===========================================================================
  // T1 stage
  // ===========================================================================
  row_t      row_q              [SetsPerBank];
  logic      second_valid_q;
  ahead_t    second_q;
  logic      busy_valid_q       [  BusyDepth];
  busy_t     busy_q             [  BusyDepth];
  logic      t2_valid_q;
  pipe_op_t  t2_op_q;
  set_t      t2_set_q;

  tag_t      t1_tag             [    NumWays];
  part_idx_t t1_owner           [    NumWays];
  port_idx_t t1_keeper          [    NumWays];
  way_mask_t t1_match;
  logic      t1_head;
  way_mask_t t1_own;
  way_mask_t t1_stuck;
  way_mask_t t1_held;
  way_mask_t t1_busy;
  logic      t1_same_set_ahead;
  logic      t1_same_line_ahead;
  logic      t1_fill_next;
  logic      t1_flush_held;
  row_t      t1_row;
  part_cfg_t t1_cfg;

  // The RAM read at I missed the tag writes of the ops then at T2 and T3. The
  // op that was at T3 is patched here from the second record, the one that
  // was at T2 from the ahead record, younger last.
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      t1_tag[w]    = ram_rdata[w*EntryWidth+:TagWidth];
      t1_owner[w]  = ram_rdata[w*EntryWidth+TagWidth+:PartIdxWidth];
      t1_keeper[w] = ram_rdata[w*EntryWidth+TagWidth+PartIdxWidth+:PortIdxWidth];
      if (second_valid_q && second_q.tag_we && second_q.set == t1_set_q &&
          second_q.tag_way == way_idx_t'(w)) begin
        t1_tag[w]    = second_q.tag;
        t1_owner[w]  = second_q.part;
        t1_keeper[w] = second_q.port;
      end
      if (ahead_valid_q && ahead_q.tag_we && ahead_q.set == t1_set_q &&
          ahead_q.tag_way == way_idx_t'(w)) begin
        t1_tag[w]    = ahead_q.tag;
        t1_owner[w]  = ahead_q.part;
        t1_keeper[w] = ahead_q.port;
      end
      t1_match[w] = (t1_tag[w] == t1_op_q.addr[LineAddrWidth-1:BankWidth+SetWidth]);
      t1_busy[w]  = 1'b0;
      for (int k = 0; k < BusyDepth; k++) begin
        t1_busy[w] = t1_busy[w] | (busy_valid_q[k] && busy_q[k].set == t1_set_q &&
                                   busy_q[k].way == way_idx_t'(w));
      end
    end
    t1_same_set_ahead  = t2_valid_q && (t2_set_q == t1_set_q);
    t1_same_line_ahead = (t2_op_q.addr == t1_op_q.addr);
    t1_fill_next       = mshr_tag_fill_f2.valid && (set_t'(mshr_tag_fill_f2.set) == t1_set_q);
    // The flushed line is compared a stage early, so the T2 decision only
    // reads a flag. Replays are never held, because the flush waits for
    // their tracker.
    t1_flush_held      = csr_tag_flush_hold && (t1_op_q.src == SrcPort) && !t1_op_q.replay &&
                         (t1_op_q.addr == csr_tag_flush_addr);
    t1_cfg             = csr_tag_part_cfg[PartSelWidth'(t1_op_q.part)];
    if (int'(t1_op_q.part) >= NumPartitions) begin
      t1_cfg = csr_tag_part_cfg[0];
    end
  end

  // Port reports of the op and of each way's keeper. A way whose tag the op
  // one ahead writes is left pending and not kept, so its flags need no
  // forward at T2.
  always_comb begin
    t1_head = (t1_op_q.src == SrcPort) && port_tag_head[t1_op_q.port].valid &&
              (port_tag_head[t1_op_q.port].slot == t1_op_q.slot);
    for (int w = 0; w < NumWays; w++) begin
      t1_own[w]   = (t1_keeper[w] == t1_op_q.port);
      t1_stuck[w] = port_tag_head[t1_keeper[w]].valid && port_tag_head[t1_keeper[w]].wait_data;
      t1_held[w]  = port_tag_head[t1_keeper[w]].r_held;
    end
  end

  // Row read, with the fill written this cycle
  always_comb begin
    t1_row = row_q[t1_set_q];
    if (fill_q.valid && (set_t'(fill_q.set) == t1_set_q)) begin
      t1_row = fill_apply(t1_row, fill_q);
    end
  end

  // ===========================================================================
  // T2 forwarding
  // ===========================================================================
  // The row, match and busy ways of the op ahead were forwarded at T1. Its tag
  // is forwarded here from the ahead record, which keeps the decoded tag way
  // of the T2 decision off the wide T1 tag registers.
  row_t       t2_row_q;
  tag_t       t2_tag_q            [NumWays];
  part_idx_t  t2_owner_q          [NumWays];
  logic       t2_head_q;
  way_mask_t  t2_allowed_q;
  way_mask_t  t2_kept_taken_q;
  way_mask_t  t2_kept_read_q;
  logic       t2_take_kept_q;
  logic       t2_curr_read_q;
  logic       t2_bypass_write_q;
  way_mask_t  t2_own_q;
  way_mask_t  t2_stuck_q;
  way_mask_t  t2_held_q;
  way_mask_t  t2_match_q;
  way_mask_t  t2_busy_q;
  logic       t2_same_set_ahead_q;
  logic       t2_fill_match_q;
  logic       t2_flush_held_q;
  part_cfg_t  t2_cfg_q;

  row_t       row_fwd;
  tag_t       tag_fwd             [NumWays];
  part_idx_t  owner_fwd           [NumWays];
  mesi_e      state_fwd           [NumWays];
  line_addr_t addr_fwd            [NumWays];

  always_comb begin
    row_fwd   = t2_row_q;
    tag_fwd   = t2_tag_q;
    owner_fwd = t2_owner_q;
    if (t2_fill_match_q) begin
      row_fwd = fill_apply(row_fwd, fill_q);
    end
    if (t2_same_set_ahead_q && ahead_q.tag_we) begin
      tag_fwd[ahead_q.tag_way]   = ahead_q.tag;
      owner_fwd[ahead_q.tag_way] = ahead_q.part;
    end
    for (int w = 0; w < NumWays; w++) begin
      state_fwd[w] = row_fwd.state[w];
      addr_fwd[w]  = {tag_fwd[w], t2_set_q, BankWidth'(BankIndex)};
    end
  end

  // ===========================================================================
  // T3 records
  // ===========================================================================
  trk_alloc_t   trk_alloc_q;
  trk_merge_t   trk_merge_q;
  evict_alloc_t evict_alloc_q;
  evict_snoop_t evict_snoop_q;
  logic         park_valid_q;
  trk_idx_t     park_trk_q;

  // ===========================================================================
  // Bypass of the op one ahead
  // ===========================================================================
  // The search results come from flops and miss the decision of the op one
  // ahead, which is still at T3. Its records are applied here as the tables
  // will hold them after its T3.
  trk_lookup_t   trk_lookup;
  trk_member_t   trk_member;
  evict_lookup_t evict_lookup;
  logic          recent_trk_hit;
  logic          recent_evict_hit;
  logic          class_ok;

  always_comb begin
    trk_lookup   = mshr_tag_lookup_t2;
    trk_member   = mshr_tag_member_t2;
    evict_lookup = evict_tag_lookup_t2;

    // new tracker on the line
    recent_trk_hit = trk_alloc_q.valid && (trk_alloc_q.kind != TrkCacheFlush) &&
                     (trk_alloc_q.addr == t2_op_q.addr);
    class_ok       = ((t2_op_q.kind == OpRead) && trk_merges_reads(trk_alloc_q.kind)) ||
                     ((t2_op_q.kind inside {OpWrite, OpAtomic}) &&
                      trk_merges_writes(trk_alloc_q.kind));
    if (recent_trk_hit) begin
      trk_lookup.hit           = 1'b1;
      trk_lookup.trk           = trk_alloc_q.trk;
      trk_lookup.kind          = trk_alloc_q.kind;
      trk_lookup.go_seen       = 1'b0;
      trk_lookup.go_state      = GoI;
      trk_lookup.accepts_merge = class_ok && (trk_alloc_q.part == t2_op_q.part);
      trk_member               = '0;
    end

    // snoop parked on the tracker found
    if (park_valid_q && trk_lookup.hit && (park_trk_q == trk_lookup.trk)) begin
      trk_lookup.accepts_merge = 1'b0;
    end

    // merge into the tracker found
    if (trk_merge_q.valid && trk_lookup.hit && (trk_merge_q.trk == trk_lookup.trk)) begin
      trk_member.last = 1'b0;
    end

    // eviction entry allocated for the line
    recent_evict_hit = evict_alloc_q.valid && (evict_alloc_q.addr == t2_op_q.addr);
    if (recent_evict_hit) begin
      evict_lookup.hit      = 1'b1;
      evict_lookup.evict    = evict_alloc_q.evict;
      evict_lookup.go_seen  = 1'b0;
      evict_lookup.state    = evict_alloc_q.state;
      evict_lookup.fwd_done = 1'b0;
    end

    // eviction snoop on the entry found
    if (evict_snoop_q.valid && evict_lookup.hit && (evict_snoop_q.evict == evict_lookup.evict)) begin
      if (evict_snoop_q.fwd) begin
        evict_lookup.fwd_done = 1'b1;
      end
      if (evict_snoop_q.invalidate) begin
        evict_lookup.state = MesiI;
      end else if (evict_snoop_q.fwd || evict_snoop_q.shared) begin
        evict_lookup.state = MesiS;
      end
    end
  end

  // ===========================================================================
  // Offer choice
  // ===========================================================================
  // Candidate 1 is taken only when the last decision of this bank took
  // candidate 0, which the provider learns one cycle too late to withdraw.
  trk_offer_t   trk_offer;
  evict_offer_t evict_offer;
  pull_offer_t  pull_offer;
  logic         evict_second;
  logic         pull_second;

  always_comb begin
    trk_offer    = mshr_tag_offer.cand[0];
    evict_offer  = evict_tag_offer.cand[0];
    pull_offer   = evict_tag_pull_offer.cand[0];
    evict_second = 1'b0;
    pull_second  = 1'b0;
    if (trk_alloc_q.valid && (trk_alloc_q.trk == mshr_tag_offer.cand[0].trk)) begin
      trk_offer = mshr_tag_offer.cand[1];
    end
    if (evict_alloc_q.valid && (evict_alloc_q.evict == evict_tag_offer.cand[0].evict)) begin
      evict_offer  = evict_tag_offer.cand[1];
      evict_second = 1'b1;
    end
    if (trk_alloc_q.valid && trk_alloc_q.pull_valid &&
        (trk_alloc_q.pull == evict_tag_pull_offer.cand[0].pull)) begin
      pull_offer  = evict_tag_pull_offer.cand[1];
      pull_second = 1'b1;
    end
  end

  // ===========================================================================
  // T2 decision
  // ===========================================================================
  pipe_op_t           t2_op;
  outcome_t           outcome;
  perf_event_t        perf;
  data_op_t           data_op;
  trk_alloc_t         trk_alloc;
  trk_merge_t         trk_merge;
  evict_alloc_t       evict_alloc;
  evict_snoop_t       evict_snoop;
  mesi_e              state_new   [NumWays];
  way_mask_t          pend_new;
  way_mask_t          kept_new;
  logic               plru_we;
  logic         [6:0] plru_new;
  logic               tag_we;
  way_idx_t           tag_way;
  logic               rmw_busy;
  way_idx_t           rmw_way;
  row_t               row_new;

  always_comb begin
    t2_op       = t2_op_q;
    t2_op.valid = t2_valid_q;
  end

  dh_tag_decide u_decide (
      .op          (t2_op),
      .cfg         (t2_cfg_q),
      .flush_held  (t2_flush_held_q),
      .set         (set_idx_t'(t2_set_q)),
      .way_state   (state_fwd),
      .way_pend    (row_fwd.pend),
      .way_kept    (row_fwd.kept),
      .victim_allowed(t2_allowed_q),
      .kept_taken  (t2_kept_taken_q),
      .kept_read_vec(t2_kept_read_q),
      .take_kept   (t2_take_kept_q),
      .curr_read   (t2_curr_read_q),
      .bypass_write(t2_bypass_write_q),
      .way_match   (t2_match_q),
      .way_busy    (t2_busy_q),
      .way_owner   (owner_fwd),
      .way_addr    (addr_fwd),
      .plru        (row_fwd.plru),
      .trk_lookup  (trk_lookup),
      .trk_member  (trk_member),
      .trk_offer   (trk_offer),
      .evict_lookup(evict_lookup),
      .evict_offer (evict_offer),
      .evict_offers(evict_tag_offer),
      .evict_second(evict_second),
      .pull_offer  (pull_offer),
      .pull_offers (evict_tag_pull_offer),
      .pull_second (pull_second),
      .outcome     (outcome),
      .perf        (perf),
      .data_op     (data_op),
      .trk_alloc   (trk_alloc),
      .trk_merge   (trk_merge),
      .evict_alloc (evict_alloc),
      .evict_snoop (evict_snoop),
      .state_new   (state_new),
      .pend_new    (pend_new),
      .kept_new    (kept_new),
      .plru_we     (plru_we),
      .plru_new    (plru_new),
      .tag_we      (tag_we),
      .tag_way     (tag_way),
      .rmw_busy    (rmw_busy),
      .rmw_way     (rmw_way)
  );

  assign tag_data_op_t2 = data_op;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      row_new.state[w] = state_new[w];
    end
    row_new.pend = pend_new;
    row_new.kept = kept_new;
    row_new.plru = plru_we ? plru_new : row_fwd.plru;
  end

  // ===========================================================================
  // T1 forwarding and T1 to T2 registers
  // ===========================================================================
  // The write of the op now at T2 is forwarded into the T1 row, match and
  // busy ways before the register, which keeps those muxes off the T2 decision.
  row_t      t1_row_fwd;
  way_mask_t t1_match_fwd;
  way_mask_t t1_busy_fwd;

  always_comb begin
    t1_row_fwd   = t1_row;
    t1_match_fwd = t1_match;
    t1_busy_fwd  = t1_busy;
    if (t1_same_set_ahead) begin
      t1_row_fwd = row_new;
      if (tag_we) begin
        t1_match_fwd[tag_way] = t1_same_line_ahead;
      end
      if (rmw_busy) begin
        t1_busy_fwd[rmw_way] = 1'b1;
      end
    end
  end

  // Victim ways and kept-line escapes of the op, from the row as T2 will see
  // it with the fill of this cycle applied. They are registered so that the
  // kept and held terms stay off the T2 decision. A way kept for a port
  // whose R channel is held counts as not kept.
  row_t      t1_row_next;
  way_mask_t t1_allowed;
  way_mask_t t1_kept_taken;
  way_mask_t t1_kept_read;
  logic      t1_take_kept;
  logic      t1_curr_read;
  logic      t1_bypass_write;

  always_comb begin
    way_mask_t kept_vec;
    way_mask_t stuck_vec;
    logic      set_full;
    t1_row_next = t1_row_fwd;
    if (t1_fill_next) begin
      t1_row_next = fill_apply(t1_row_next, mshr_tag_fill_f2);
    end
    kept_vec        = t1_cfg.way_mask & t1_row_next.kept & ~t1_held;
    stuck_vec       = kept_vec & t1_stuck;
    set_full        = (t1_cfg.way_mask & ~t1_row_next.pend & ~kept_vec) == '0;
    t1_allowed      = t1_cfg.way_mask & ~t1_row_next.pend & ~t1_busy_fwd & ~kept_vec;
    // a kept line may also be pending for an upgrade, which it must keep
    t1_kept_taken   = stuck_vec & ~t1_busy_fwd & ~t1_row_next.pend;
    // A port has one request per line in flight, so a read of the keeper's
    // port that finds its kept line is the kept read itself
    t1_kept_read    = (t1_op_q.kind == OpRead) ? (t1_match_fwd & t1_row_next.kept & t1_own) : '0;
    t1_take_kept    = set_full && (t1_op_q.kind == OpAtomic) && t1_head && (t1_kept_taken != '0);
    t1_curr_read    = set_full && (t1_op_q.kind == OpRead) && t1_head && (stuck_vec != '0);
    t1_bypass_write = set_full && (t1_op_q.kind == OpWrite) && (kept_vec != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= t1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (t1_valid_q) begin
      t2_op_q             <= t1_op_q;
      t2_set_q            <= t1_set_q;
      t2_row_q            <= t1_row_fwd;
      t2_tag_q            <= t1_tag;
      t2_owner_q          <= t1_owner;
      t2_head_q           <= t1_head;
      t2_allowed_q        <= t1_allowed;
      t2_kept_taken_q     <= t1_kept_taken;
      t2_kept_read_q      <= t1_kept_read;
      t2_take_kept_q      <= t1_take_kept;
      t2_curr_read_q      <= t1_curr_read;
      t2_bypass_write_q   <= t1_bypass_write;
      t2_own_q            <= t1_own;
      t2_stuck_q          <= t1_stuck;
      t2_held_q           <= t1_held;
      t2_match_q          <= t1_match_fwd;
      t2_busy_q           <= t1_busy_fwd;
      t2_same_set_ahead_q <= t1_same_set_ahead;
      t2_fill_match_q     <= t1_fill_next;
      t2_flush_held_q     <= t1_flush_held;
      t2_cfg_q            <= t1_cfg;
    end
  end

  // ===========================================================================
  // State flops
  // ===========================================================================
  // A fill to the set that T2 rewrites this cycle is already folded into the
  // T2 row, so the T2 write, which comes last, replaces it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SetsPerBank; s++) begin
        row_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SetsPerBank; s++) begin
        for (int w = 0; w < NumWays; w++) begin
          if (fill_set_hot_q[s] && fill_way_hot_q[w]) begin
            if (!fill_q.pending_only) begin
              row_q[s].state[w] <= fill_q.state;
            end
            row_q[s].pend[w] <= fill_q.keep;
            row_q[s].kept[w] <= fill_kept_next(
                row_q[s].pend[w],
                row_q[s].kept[w],
                fill_q.pending_only ? row_q[s].state[w] : fill_q.state,
                fill_q.kept
            );
          end
        end
      end
      if (t2_valid_q) begin
        row_q[t2_set_q] <= row_new;
      end
    end
  end

  // ===========================================================================
  // Ahead records and read-modify-write window
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
      for (int k = 0; k < BusyDepth; k++) begin
        busy_valid_q[k] <= 1'b0;
      end
    end else begin
      ahead_valid_q   <= t2_valid_q;
      second_valid_q  <= ahead_valid_q;
      busy_valid_q[0] <= t2_valid_q && rmw_busy;
      for (int k = 1; k < BusyDepth; k++) begin
        busy_valid_q[k] <= busy_valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    ahead_q.set     <= t2_set_q;
    ahead_q.tag_we  <= tag_we;
    ahead_q.tag_way <= tag_way;
    ahead_q.tag     <= t2_op_q.addr[LineAddrWidth-1:BankWidth+SetWidth];
    ahead_q.part    <= t2_op_q.part;
    ahead_q.port    <= t2_op_q.port;
    second_q        <= ahead_q;
    for (int w = 0; w < NumWays; w++) begin
      ahead_way_hot_q[w] <= (tag_way == way_idx_t'(w));
    end
    busy_q[0].set <= t2_set_q;
    busy_q[0].way <= rmw_way;
    for (int k = 1; k < BusyDepth; k++) begin
      busy_q[k] <= busy_q[k-1];
    end
  end

  // ===========================================================================
  // T3 outputs
  // ===========================================================================
  // The snoop park record follows the outcome, because the bank parks a
  // snoop only on the tracker it found.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_outcome_t3  <= '0;
      tag_csr_perf_t3 <= '0;
      trk_alloc_q     <= '0;
      trk_merge_q     <= '0;
      evict_alloc_q   <= '0;
      evict_snoop_q   <= '0;
      park_valid_q    <= 1'b0;
      park_trk_q      <= '0;
    end else begin
      tag_outcome_t3  <= outcome;
      tag_csr_perf_t3 <= t2_valid_q ? perf : '0;
      trk_alloc_q     <= trk_alloc;
      trk_merge_q     <= trk_merge;
      evict_alloc_q   <= evict_alloc;
      evict_snoop_q   <= evict_snoop;
      park_valid_q    <= t2_valid_q && (t2_op_q.kind == OpSnoop) && (outcome.outcome == OutParkTrk);
      park_trk_q      <= outcome.trk;
    end
  end

  assign tag_mshr_alloc_t3  = trk_alloc_q;
  assign tag_mshr_merge_t3  = trk_merge_q;
  assign tag_evict_alloc_t3 = evict_alloc_q;
  assign tag_evict_snoop_t3 = evict_snoop_q;

endmodule
