// -----------------------------------------------------------------------------
// tb_pipe.sv : arbiter and tag pipeline unit testbench
// -----------------------------------------------------------------------------
module tb_pipe;
  import dh_pkg::*;

  // The models read only the fields they need from the unit structs
  /* verilator lint_off UNUSEDSIGNAL */

  // ===========================================================================
  // Configuration
  // ===========================================================================
  localparam int NumPorts = 4;
  localparam int NumTrackers = 32;
  localparam int CapacityKib = 32;
  localparam int NumPartitions = 4;
  localparam int SetsPerBank = int'(sets_per_bank(CapacityKib));
  localparam int SetWidth = $clog2(SetsPerBank);
  localparam int MaxCycles = 200000;
  localparam int RandomCycles = 30000;
  localparam int StallLimit = 4000;

  // ===========================================================================
  // Clock, reset and DUT wiring
  // ===========================================================================
  logic clk;
  logic rst_n = 1'b0;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                 port_arb_req_valid  [     NumPorts];
  port_req_t            port_arb_req        [     NumPorts];
  line_data_t           port_arb_req_wdata  [     NumPorts];
  line_strb_t           port_arb_req_wstrb  [     NumPorts];
  logic                 arb_port_req_ready  [     NumPorts];
  pipe_op_t             snp_arb_op          [     NumBanks];
  logic                 arb_snp_ready       [     NumBanks];
  pipe_op_t             csr_arb_flush_op;
  logic                 arb_csr_flush_ready;
  logic                 mshr_arb_fill_req   [     NumBanks];
  logic                 mshr_arb_fill_group [     NumBanks];
  logic                 arb_mshr_fill_grant [     NumBanks];
  pipe_op_t             arb_tag_op_i        [     NumBanks];
  line_data_t           arb_data_wdata_i    [     NumBanks];
  line_strb_t           arb_data_wstrb_i    [     NumBanks];
  outcome_t             tag_outcome_t3      [     NumBanks];
  credit_return_t       mshr_arb_credit     [   NumBanks+1];
  part_idx_t            csr_arb_port_part   [     NumPorts];
  logic           [7:0] csr_arb_port_weight [     NumPorts];
  part_cfg_t            part_cfg            [NumPartitions];
  logic                 arb_csr_trk_full    [NumPartitions];
  trk_lookup_t          mshr_tag_lookup_t2  [     NumBanks];
  trk_member_t          mshr_tag_member_t2  [     NumBanks];
  trk_merge_t           tag_mshr_merge_t3   [     NumBanks];
  trk_offer2_t          mshr_tag_offer      [     NumBanks];
  evict_lookup_t        evict_tag_lookup_t2 [     NumBanks];
  evict_offer2_t        evict_tag_offer     [     NumBanks];
  pull_offer2_t         evict_tag_pull_offer[     NumBanks];
  fill_state_t          mshr_tag_fill_f2    [     NumBanks];
  port_head_t           port_tag_head       [     MaxPorts];
  data_op_t             tag_data_op_t2      [     NumBanks];
  trk_alloc_t           tag_mshr_alloc_t3   [     NumBanks];
  evict_alloc_t         tag_evict_alloc_t3  [     NumBanks];
  evict_snoop_t         tag_evict_snoop_t3  [     NumBanks];
  perf_event_t          tag_csr_perf_t3     [     NumBanks];
  logic                 csr_tag_flush_hold;
  line_addr_t           csr_tag_flush_addr;

  // The bench fills no kept line, so the port reports stay empty
  always_comb begin
    for (int p = 0; p < MaxPorts; p++) begin
      port_tag_head[p] = '0;
    end
  end

  dh_arb #(
      .NumPorts     (NumPorts),
      .NumPartitions(NumPartitions),
      .NumTrackers  (NumTrackers)
  ) u_arb (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_arb_req_valid (port_arb_req_valid),
      .port_arb_req       (port_arb_req),
      .port_arb_req_wdata (port_arb_req_wdata),
      .port_arb_req_wstrb (port_arb_req_wstrb),
      .arb_port_req_ready (arb_port_req_ready),
      .snp_arb_op         (snp_arb_op),
      .arb_snp_ready      (arb_snp_ready),
      .csr_arb_flush_op   (csr_arb_flush_op),
      .arb_csr_flush_ready(arb_csr_flush_ready),
      .mshr_arb_fill_req  (mshr_arb_fill_req),
      .mshr_arb_fill_group(mshr_arb_fill_group),
      .arb_mshr_fill_grant(arb_mshr_fill_grant),
      .arb_tag_op_i       (arb_tag_op_i),
      .arb_data_wdata_i   (arb_data_wdata_i),
      .arb_data_wstrb_i   (arb_data_wstrb_i),
      .tag_outcome_t3     (tag_outcome_t3),
      .mshr_arb_credit    (mshr_arb_credit),
      .csr_arb_port_part  (csr_arb_port_part),
      .csr_arb_port_weight(csr_arb_port_weight),
      .csr_arb_part_cfg   (part_cfg),
      .arb_csr_trk_full   (arb_csr_trk_full)
  );

  dh_tag #(
      .NumPartitions(NumPartitions),
      .CapacityKib  (CapacityKib)
  ) u_tag (
      .clk                 (clk),
      .rst_n               (rst_n),
      .arb_tag_op_i        (arb_tag_op_i),
      .csr_tag_part_cfg    (part_cfg),
      .csr_tag_flush_hold  (csr_tag_flush_hold),
      .csr_tag_flush_addr  (csr_tag_flush_addr),
      .mshr_tag_lookup_t2  (mshr_tag_lookup_t2),
      .mshr_tag_member_t2  (mshr_tag_member_t2),
      .mshr_tag_offer      (mshr_tag_offer),
      .evict_tag_lookup_t2 (evict_tag_lookup_t2),
      .evict_tag_offer     (evict_tag_offer),
      .evict_tag_pull_offer(evict_tag_pull_offer),
      .mshr_tag_fill_f2    (mshr_tag_fill_f2),
      .port_tag_head       (port_tag_head),
      .tag_data_op_t2      (tag_data_op_t2),
      .tag_mshr_alloc_t3   (tag_mshr_alloc_t3),
      .tag_mshr_merge_t3   (tag_mshr_merge_t3),
      .tag_evict_alloc_t3  (tag_evict_alloc_t3),
      .tag_evict_snoop_t3  (tag_evict_snoop_t3),
      .tag_outcome_t3      (tag_outcome_t3),
      .tag_csr_perf_t3     (tag_csr_perf_t3)
  );

  // ===========================================================================
  // Helpers
  // ===========================================================================
  int cycle;

  function automatic line_addr_t make_line(int tag, int set, int bank);
    line_addr_t line;
    line = '0;
    line[BankWidth-1:0] = BankWidth'(bank);
    line[BankWidth+:SetWidth] = SetWidth'(set);
    line[LineAddrWidth-1:BankWidth+SetWidth] = (LineAddrWidth - BankWidth - SetWidth)'(tag);
    return line;
  endfunction

  function automatic int line_bank(line_addr_t line);
    return int'(line[BankWidth-1:0]);
  endfunction

  function automatic int line_set(line_addr_t line);
    return int'(line[BankWidth+:SetWidth]);
  endfunction

  task automatic fail(string message);
    $display("[%0d] FAIL: %s", cycle, message);
    $fatal(1, "tb_pipe failed");
  endtask

  // ===========================================================================
  // Reference cache state
  // ===========================================================================
  line_addr_t       ref_line [NumBanks][SetsPerBank] [NumWays];
  int               ref_owner[NumBanks][SetsPerBank] [NumWays];
  mesi_e            ref_state[NumBanks][SetsPerBank] [NumWays];
  bit               ref_pend [NumBanks][SetsPerBank] [NumWays];
  bit         [6:0] ref_plru [NumBanks][SetsPerBank];

  typedef struct {
    int bank;
    int set;
    int way;
    int cyc;
  } busy_rec_t;
  busy_rec_t busy_list[$];

  // Tree PLRU: node 0 root, 1..2 halves, 3..6 pairs; a 0 bit sends the victim low
  function automatic bit [6:0] plru_touch(bit [6:0] bits, int way);
    bit [6:0] result;
    result = bits;
    result[0] = ((way >> 2) & 1) == 0;
    result[1+((way>>2)&1)] = ((way >> 1) & 1) == 0;
    result[3+((way>>1)&3)] = (way & 1) == 0;
    return result;
  endfunction

  function automatic int plru_victim(bit [6:0] bits, bit [7:0] allowed);
    int node;
    int low;
    int size;
    bit lower_any;
    bit upper_any;
    bit go_upper;
    low  = 0;
    size = 8;
    node = 0;
    while (size > 1) begin
      lower_any = 1'b0;
      upper_any = 1'b0;
      for (int w = low; w < low + size / 2; w++) lower_any |= allowed[w];
      for (int w = low + size / 2; w < low + size; w++) upper_any |= allowed[w];
      go_upper = bits[node] ? upper_any : !lower_any;
      if (go_upper) low = low + size / 2;
      node = 2 * node + 1 + int'(go_upper);
      size = size / 2;
    end
    return low;
  endfunction

  function automatic mesi_e snoop_table(h2d_snp_opcode_e opcode, mesi_e prior, output bit fwd);
    fwd = (prior == MesiM);
    case (opcode)
      SnpData: return (prior == MesiI) ? MesiI : MesiS;
      SnpInv:  return MesiI;
      default: return (prior == MesiM) ? MesiS : prior;
    endcase
  endfunction

  // ===========================================================================
  // Tracker, eviction and pull models
  // ===========================================================================
  typedef struct packed {
    bit         live;
    line_addr_t addr;
    bit         in_cam;
    trk_kind_e  kind;
    int         bank;
    int         set;
    int         way;
    bit         cacheable;
    op_kind_e   primary;
    int         port;
    bit         from_port;
    int         part;
    bit         credit;
    int         go_time;
    bit         go_seen;
    go_state_e  go_state;
    int         phase;
    int         f2_time;
    bit         pull_valid;
    int         pull;
    bit   [7:0] merged;
    bit         woken;
    bit         snooped;
  } trk_model_t;

  typedef struct packed {
    bit         live;
    line_addr_t addr;
    mesi_e      state;
    bit         go_seen;
    bit         fwd_done;
    int         go_time;
    int         rel_time;
  } evict_model_t;

  trk_model_t     trk_m              [    NumTrackers];

  // Reference view of the searches and offers, which includes the decision
  // of the op one ahead in the bank. The unit inputs leave it out.
  trk_lookup_t    ref_trk_lookup     [       NumBanks];
  trk_member_t    ref_trk_member     [       NumBanks];
  evict_lookup_t  ref_evict_lookup   [       NumBanks];
  trk_offer_t     ref_trk_offer      [       NumBanks];
  evict_offer_t   ref_evict_offer    [       NumBanks];
  pull_offer_t    ref_pull_offer     [       NumBanks];

  // Last decision of each bank, to be taken out of the unit inputs
  int             last_trk           [       NumBanks];
  bit             last_trk_fresh     [       NumBanks];
  trk_model_t     last_trk_before    [       NumBanks];
  int             last_park          [       NumBanks];
  int             last_evict         [       NumBanks];
  int             last_evict_snoop   [       NumBanks];
  evict_model_t   last_evict_before  [       NumBanks];
  int             last_pull          [       NumBanks];
  evict_model_t   evict_m            [NumEvictEntries];
  bit             pull_busy          [   NumPullSlots];
  int             fill_queue         [       NumBanks] [$];
  int             fill_f2_trk        [       NumBanks] [$];
  int             fill_f2_time       [       NumBanks] [$];
  int             settle_trk         [       NumBanks] [$];
  int             settle_time        [       NumBanks] [$];
  fill_state_t    f2_done_fill       [       NumBanks];
  int             f2_done_trk        [       NumBanks];
  credit_return_t credit_queue       [              $];
  bit             inject_errors;
  bit             go_force_valid;
  line_addr_t     go_force_addr;
  go_state_e      go_force_state;
  int             offer_withhold_pct;
  bit             evict_blocked;
  int             go_latency_min;
  int             go_latency_max;

  // partitions the eviction offers allow
  logic [MaxPartitions-1:0] evict_part_ok;
  bit                       evict_part_random;

  // trk events seen this cycle, for parked requesters
  bit             trk_released       [    NumTrackers];
  bit             bank_released      [       NumBanks];
  bit             evict_released;

  function automatic int trk_cam(line_addr_t addr);
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_m[t].live && trk_m[t].in_cam && trk_m[t].addr == addr) return t;
    end
    return -1;
  endfunction

  function automatic int evict_cam(line_addr_t addr);
    for (int e = 0; e < NumEvictEntries; e++) begin
      if (evict_m[e].live && evict_m[e].addr == addr) return e;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Requester models
  // ===========================================================================
  typedef enum int {
    PortIdle,
    PortPresent,
    PortWaitOutcome,
    PortWaitWake,
    PortParkTrk,
    PortParkEvict,
    PortParkTimed
  } port_phase_e;

  typedef struct packed {
    port_req_t  req;
    line_data_t wdata;
    line_strb_t wstrb;
    int         not_before;
    int         tagid;
  } port_item_t;

  port_phase_e port_phase     [NumPorts];
  port_item_t  port_cur       [NumPorts];
  port_item_t  port_queue     [NumPorts] [$];
  int          port_park_trk  [NumPorts];
  int          port_park_until[NumPorts];
  int          port_last_done [NumPorts];
  bit          port_random;
  int          random_tags = 4;
  int          port_done_count[NumPorts];

  // outcome log for directed checks
  typedef struct packed {
    int       cyc;
    int       pick_cyc;
    int       port;
    int       tagid;
    outcome_e outcome;
    logic     retry_both;
    logic     hit;
    logic     replay;
    trk_idx_t trk;
  } port_log_t;
  port_log_t port_log       [       $];
  int        port_accept_cyc[NumPorts];
  bit        port_unpicked  [NumPorts];

  // share counters for the arbitration tests
  int        credit_take_count[NumPorts];
  int        flush_over_port;

  typedef struct {
    pipe_op_t op;
    int       not_before;
  } snoop_item_t;

  bit          snoop_busy    [NumBanks];
  snoop_item_t snoop_cur     [NumBanks];
  snoop_item_t snoop_queue   [NumBanks] [$];
  int          snoop_park_trk[NumBanks];
  int          snoop_phase   [NumBanks];
  bit          snoop_random;
  int          snoop_pick_cyc[NumBanks];
  outcome_t    snoop_log     [       $];
  int          snoop_log_pick[       $];
  int          snoop_seq;

  bit          flush_busy;
  pipe_op_t    flush_cur;
  int          flush_phase;
  int          flush_until;
  int          flush_trk;
  bit          flush_random;
  pipe_op_t    flush_queue   [       $];

  // line held by a flush by address, applied at the next cycle start
  bit          hold_next;
  line_addr_t  hold_addr_next;
  bit          held_t1       [NumBanks];
  bit          held_t2       [NumBanks];
  int          count_held;
  int          count_reserved;

  // ===========================================================================
  // Pipeline tracking and expectations
  // ===========================================================================
  typedef struct packed {
    bit         valid;
    outcome_e   outcome;
    int         trk;
    bit         credit_return;
    bit         retry_both;
    bit         hit;
    bit         miss;
    mesi_e      prior;
    mesi_e      final_state;
    bit         fwd;
    bit         d_valid;
    data_kind_e d_kind;
    int         d_way;
    int         d_evict;
    int         d_pull;
    int         a_trk;
    int         a_pull;
    int         e_evict;
    bit         a_valid;
    trk_kind_e  a_kind;
    int         a_way;
    bit         a_cacheable;
    bit         a_upgrade;
    bit         a_pull_valid;
    bit         a_reissue;
    bit         m_valid;
    bit         e_valid;
    line_addr_t e_addr;
    mesi_e      e_state;
    int         e_part;
    bit         e_flush;
    bit         s_valid;
    bit         s_fwd;
    bit         s_invalidate;
    int         s_evict;
    bit         snoop;
    int         owner;
  } expect_t;

  pipe_op_t pipe_i   [NumBanks];
  pipe_op_t pipe_t1  [NumBanks];
  pipe_op_t pipe_t2  [NumBanks];
  int       pick_i   [NumBanks];
  int       pick_t1  [NumBanks];
  int       pick_t2  [NumBanks];
  expect_t  expect_t3[NumBanks];
  pipe_op_t op_t3    [NumBanks];
  int       pick_t3  [NumBanks];

  // interlock and data port bookkeeping
  typedef struct {
    line_addr_t addr;
    int         cyc;
    int         bank;
  } write_pick_t;
  write_pick_t write_picks        [            $];
  int          port_use           [     NumBanks] [NumWayGroups][64];
  int          port_use_cyc       [     NumBanks] [NumWayGroups][64];

  // credit bookkeeping
  int          held               [NumPartitions];
  int          held_max           [NumPartitions];
  int          pool_used_max;
  int          trk_full_count     [NumPartitions];

  // counters for the summary
  int          count_ops;
  int          count_hits;
  int          count_allocs;
  int          count_evicts;
  int          count_evicts_other;
  int          count_snoops;
  int          count_park_set;
  int          count_retry_groups;
  int          count_flush;
  int          count_merges;
  int          count_merge_backs;
  int          count_settles;
  int          count_reissues;
  int          count_alloc_by_addr[  line_addr_t];

  // ===========================================================================
  // Data-port use check
  // ===========================================================================
  task automatic use_port(int bank, int group, int when, string what);
    int slot;
    slot = when % 64;
    if (port_use_cyc[bank][group][slot] != when) begin
      port_use_cyc[bank][group][slot] = when;
      port_use[bank][group][slot]     = 0;
    end
    port_use[bank][group][slot]++;
    if (port_use[bank][group][slot] > 1) begin
      fail($sformatf("data port conflict bank %0d group %0d at %0d (%s)", bank, group, when, what));
    end
  endtask

  // A partial write or atomic reserves its groups for its D5 at pick, whatever
  // its T2 outcome, so the reservations are kept from the I stage.
  int rmw_i_cyc[NumBanks][NumWayGroups][64];

  task automatic note_rmw(int bank, pipe_op_t op);
    if (op.src != SrcPort || !(op.kind == OpAtomic || (op.kind == OpWrite && !op.full))) return;
    for (int g = 0; g < NumWayGroups; g++) begin
      if (op.groups[g]) rmw_i_cyc[bank][g][cycle%64] = cycle;
    end
  endtask

  // An op at I in cycle k has its D5 at k+7, which meets a fill granted at k+4.
  // One cycle either side is allowed.
  function automatic bit rmw_near(int bank, int group, int when);
    for (int k = when - 5; k <= when - 3; k++) begin
      if (k >= 0 && rmw_i_cyc[bank][group][k%64] == k) return 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Reference decision at T2
  // ===========================================================================
  function automatic bit busy_way(int bank, int set, int way);
    foreach (busy_list[i]) begin
      if (busy_list[i].bank == bank && busy_list[i].set == set && busy_list[i].way == way &&
          cycle - busy_list[i].cyc >= 1 && cycle - busy_list[i].cyc <= 5)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic expect_t predict(int b, pipe_op_t op, int trk_hit, int ev_hit);
    expect_t         x;
    part_cfg_t       cfg;
    int              set;
    bit        [7:0] valid_ways;
    bit        [7:0] match;
    bit        [7:0] line_vec;
    bit        [7:0] pend_vec;
    bit        [7:0] allowed;
    int              hw;
    int              vw;
    bit              own;
    bit              alloc_mode;
    bit              trk_ok;
    bit              evict_ok;
    bit              pull_ok;
    bit              go_cacheable;
    mesi_e           vstate;
    int              fw;
    bit              owner_ok;

    x = '0;
    x.valid = 1'b1;
    x.outcome = OutRetry;
    x.trk = int'(op.trk);
    cfg = part_cfg[int'(op.part)];
    set = (op.kind == OpFlushWay) ? int'(op.flush_set) : line_set(op.addr);
    hw = -1;
    for (int w = 0; w < NumWays; w++) begin
      valid_ways[w] = (ref_state[b][set][w] != MesiI);
      match[w] = (valid_ways[w] || ref_pend[b][set][w]) && ref_line[b][set][w] == op.addr;
      line_vec[w] = match[w] && valid_ways[w] && !ref_pend[b][set][w];
      pend_vec[w] = match[w] && ref_pend[b][set][w];
      if (match[w] && hw < 0) hw = w;
    end
    own = op.replay && trk_hit >= 0 && trk_hit == int'(op.trk) && ref_trk_member[b].own;
    alloc_mode = (op.kind == OpAtomic) || (op.alloc && !cfg.no_alloc && cfg.way_mask != 0);
    trk_ok = ref_trk_offer[b].valid && op.credit;
    pull_ok = ref_pull_offer[b].valid && ref_pull_offer[b].part_ok[op.part];
    go_cacheable = trk_hit >= 0 && trk_m[trk_hit].go_seen &&
                   trk_m[trk_hit].go_state inside {GoS, GoE, GoM};

    case (op.kind)
      OpRead, OpWrite, OpAtomic: begin
        if (held_t2[b]) begin
          x.outcome = OutParkFlush;
          count_held++;
        end else if (own && op.kind == OpWrite && trk_m[trk_hit].go_seen && trk_m[trk_hit].go_state == GoI &&
            trk_m[trk_hit].kind inside {TrkRdOwn, TrkRdOwnNoData}) begin
          // GO-I: the write goes out again uncached on its own tracker
          if (!pull_ok) begin
            x.outcome = OutParkEvict;
          end else begin
            x.outcome = OutOwned;
            x.trk = int'(op.trk);
            x.a_valid = 1;
            x.a_reissue = 1;
            x.a_kind = op.full ? TrkItoMWr : TrkWrInv;
            x.a_pull_valid = 1;
            x.d_valid = 1;
            x.d_kind = DataPull;
            x.d_pull = int'(ref_pull_offer[b].pull);
          end
        end else if (own) begin
          if (hw < 0 || !pend_vec[hw] ||
              (op.kind != OpRead && !(ref_state[b][set][hw] inside {MesiE, MesiM}))) begin
            x.outcome = OutError;
          end else if (!op.groups[hw/4]) begin
            x.retry_both = 1;
          end else begin
            x.outcome = OutDone;
            x.d_valid = 1;
            x.d_way = hw;
            x.d_kind = (op.kind == OpRead) ? DataReadPort : (op.kind == OpAtomic) ? DataAtomic :
                       op.full ? DataWriteFull : DataWriteRmw;
            ref_pend[b][set][hw] = !ref_trk_member[b].last;
            if (op.kind != OpRead) ref_state[b][set][hw] = MesiM;
            ref_plru[b][set] = plru_touch(ref_plru[b][set], hw);
          end
        end else if (trk_hit >= 0 && ref_trk_lookup[b].accepts_merge && !op.replay &&
                     op.src == SrcPort && ((op.kind == OpAtomic) ? !cfg.no_alloc : alloc_mode)) begin
          x.outcome = OutOwned;
          x.trk = trk_hit;
          x.miss = 1;
          x.m_valid = 1;
        end else if (trk_hit >= 0) begin
          x.outcome = OutParkTrk;
          x.trk = trk_hit;
        end else if (ev_hit >= 0) begin
          x.outcome = OutParkEvict;
        end else if (op.replay && op.kind == OpRead && pend_vec != 0) begin
          // read of a tracker freed at its fill: the line was kept pending for
          // it, unless a snoop has taken it since
          if (!valid_ways[hw]) begin
            ref_pend[b][set][hw] = 0;
          end else if (!op.groups[hw/4]) begin
            x.retry_both = 1;
          end else begin
            x.outcome = OutDone;
            x.d_valid = 1;
            x.d_way = hw;
            x.d_kind = DataReadPort;
            ref_pend[b][set][hw] = 0;
            ref_plru[b][set] = plru_touch(ref_plru[b][set], hw);
            count_reserved++;
          end
        end else if (pend_vec != 0) begin
          x.outcome = OutParkSet;
        end else if (line_vec != 0 &&
                     (op.kind == OpRead || ref_state[b][set][hw] inside {MesiE, MesiM})) begin
          if (!op.groups[hw/4]) begin
            x.retry_both = 1;
          end else begin
            x.outcome = OutDone;
            x.hit = !op.replay;
            x.d_valid = 1;
            x.d_way = hw;
            x.d_kind = (op.kind == OpRead) ? DataReadPort : (op.kind == OpAtomic) ? DataAtomic :
                       op.full ? DataWriteFull : DataWriteRmw;
            if (op.kind != OpRead) ref_state[b][set][hw] = MesiM;
            ref_plru[b][set] = plru_touch(ref_plru[b][set], hw);
          end
        end else if (op.kind == OpAtomic && cfg.way_mask == 0) begin
          x.outcome = OutError;
        end else if (op.kind == OpAtomic && cfg.no_alloc) begin
          x.outcome = OutParkFlush;
        end else if (line_vec != 0 && alloc_mode) begin
          if (trk_ok) begin
            x.outcome = OutOwned;
            x.trk = int'(ref_trk_offer[b].trk);
            x.miss = 1;
            x.a_valid = 1;
            x.a_kind = (op.kind == OpWrite && op.full) ? TrkRdOwnNoData : TrkRdOwn;
            x.a_way = hw;
            x.a_cacheable = 1;
            x.a_upgrade = 1;
            ref_pend[b][set][hw] = 1;
          end
        end else if (alloc_mode) begin
          for (int w = 0; w < NumWays; w++) begin
            allowed[w] = cfg.way_mask[w] && !ref_pend[b][set][w] && !busy_way(b, set, w);
          end
          vw = -1;
          for (int w = NumWays - 1; w >= 0; w--) begin
            if (allowed[w] && !valid_ways[w]) vw = w;
          end
          if (vw < 0 && allowed != 0) vw = plru_victim(ref_plru[b][set], allowed);
          if (vw < 0) begin
            x.outcome = OutParkSet;
          end else begin
            vstate = ref_state[b][set][vw];
            evict_ok = ref_evict_offer[b].valid &&
                       ref_evict_offer[b].part_ok[ref_owner[b][set][vw]];
            if (!op.groups[vw/4]) begin
              x.retry_both = 1;
            end else if (vstate inside {MesiE, MesiM} && !evict_ok) begin
              x.outcome = OutParkEvict;
            end else if (trk_ok) begin
              x.outcome = OutOwned;
              x.trk = int'(ref_trk_offer[b].trk);
              x.miss = 1;
              x.a_valid = 1;
              x.a_way = vw;
              x.a_cacheable = 1;
              x.a_kind = (op.kind == OpRead) ? (cfg.read_any ? TrkRdAny : TrkRdShared) :
                         (op.kind == OpWrite && op.full) ? TrkRdOwnNoData : TrkRdOwn;
              if (vstate inside {MesiE, MesiM}) begin
                x.e_valid = 1;
                x.e_addr  = ref_line[b][set][vw];
                x.e_state = vstate;
                x.e_part  = ref_owner[b][set][vw];
                x.owner   = x.e_part;
                x.d_valid = 1;
                x.d_kind  = DataVictim;
                x.d_way   = vw;
                x.d_evict = int'(ref_evict_offer[b].evict);
              end
              ref_line[b][set][vw] = op.addr;
              ref_owner[b][set][vw] = int'(op.part);
              ref_state[b][set][vw] = MesiI;
              ref_pend[b][set][vw] = 1;
              ref_plru[b][set] = plru_touch(ref_plru[b][set], vw);
            end
          end
        end else if (op.kind == OpRead) begin
          if (trk_ok) begin
            x.outcome = OutOwned;
            x.trk = int'(ref_trk_offer[b].trk);
            x.miss = 1;
            x.a_valid = 1;
            x.a_kind = TrkRdCurr;
          end
        end else begin
          if (!pull_ok) begin
            x.outcome = OutParkEvict;
          end else if (trk_ok) begin
            x.outcome = OutOwned;
            x.trk = int'(ref_trk_offer[b].trk);
            x.miss = 1;
            x.a_valid = 1;
            x.a_kind = !op.full ? TrkWrInv : cfg.write_cur ? TrkWrCur : TrkItoMWr;
            x.a_pull_valid = 1;
            x.d_valid = 1;
            x.d_kind = DataPull;
            x.d_pull = int'(ref_pull_offer[b].pull);
            if (line_vec != 0) ref_state[b][set][hw] = MesiI;
          end
        end
        x.credit_return = op.credit && !x.a_valid;
      end

      OpSnoop: begin
        if (trk_hit >= 0 && go_cacheable) begin
          x.outcome = OutParkTrk;
          x.trk = trk_hit;
        end else if (trk_hit >= 0 && trk_m[trk_hit].go_seen &&
                     trk_m[trk_hit].go_state inside {GoI, GoErr}) begin
          // line counted gone by the host
          x.outcome = OutSnoopDone;
          x.prior = MesiI;
          x.final_state = MesiI;
          if (pend_vec != 0) ref_state[b][set][hw] = MesiI;
        end else if (ev_hit >= 0) begin
          x.outcome = OutSnoopDone;
          x.prior = MesiI;
          x.final_state = MesiI;
          if (!evict_m[ev_hit].go_seen) begin
            x.prior = evict_m[ev_hit].state;
            x.final_state = snoop_table(op.snp_opcode, x.prior, x.fwd);
            x.fwd = x.fwd && !evict_m[ev_hit].fwd_done;
            x.s_valid = 1;
            x.s_fwd = x.fwd;
            x.s_invalidate = (x.final_state == MesiI);
            x.s_evict = ev_hit;
          end
        end else begin
          x.outcome = OutSnoopDone;
          x.prior = MesiI;
          x.final_state = MesiI;
          if (hw >= 0) begin
            x.snoop = 1;
            x.owner = ref_owner[b][set][hw];
            x.prior = ref_state[b][set][hw];
            x.final_state = snoop_table(op.snp_opcode, x.prior, x.fwd);
            ref_state[b][set][hw] = x.final_state;
            if (x.fwd) begin
              x.d_valid = 1;
              x.d_kind  = DataSnoop;
              x.d_way   = hw;
            end
          end
        end
      end

      OpFlushWay, OpFlushAddr: begin
        x.outcome = OutDone;
        fw = (op.kind == OpFlushWay) ? int'(op.flush_way) : hw;
        if (op.kind == OpFlushAddr && trk_hit >= 0) begin
          x.outcome = OutParkTrk;
          x.trk = trk_hit;
        end else if (op.kind == OpFlushAddr ? pend_vec != 0 : ref_pend[b][set][fw]) begin
          x.outcome = OutParkSet;
        end else begin
          if (op.kind == OpFlushAddr) owner_ok = (line_vec != 0);
          else owner_ok = valid_ways[fw] && (op.alloc || ref_owner[b][set][fw] == int'(op.part));
          if (owner_ok) begin
            if (busy_way(b, set, fw)) begin
              x.outcome = OutParkSet;
            end else if (ref_state[b][set][fw] == MesiS) begin
              ref_state[b][set][fw] = MesiI;
            end else if (!ref_evict_offer[b].valid ||
                         !ref_evict_offer[b].part_ok[ref_owner[b][set][fw]]) begin
              x.outcome = OutParkEvict;
            end else begin
              x.e_valid = 1;
              x.e_addr = ref_line[b][set][fw];
              x.e_state = ref_state[b][set][fw];
              x.e_part = ref_owner[b][set][fw];
              x.owner = x.e_part;
              x.e_flush = 1;
              x.d_valid = 1;
              x.d_kind = DataVictim;
              x.d_way = fw;
              x.d_evict = int'(ref_evict_offer[b].evict);
              ref_state[b][set][fw] = MesiI;
            end
          end
        end
      end

      OpClFlush, OpCacheFlush: begin
        if (op.kind == OpClFlush && hw >= 0) begin
          x.outcome = OutParkSet;
        end else if (op.kind == OpClFlush && trk_hit >= 0) begin
          x.outcome = OutParkTrk;
          x.trk = trk_hit;
        end else if (op.kind == OpClFlush && ev_hit >= 0) begin
          x.outcome = OutParkEvict;
        end else if (ref_trk_offer[b].valid) begin
          x.outcome = OutOwned;
          x.trk = int'(ref_trk_offer[b].trk);
          x.a_valid = 1;
          x.a_kind = (op.kind == OpClFlush) ? TrkClFlush : TrkCacheFlush;
        end
      end

      default: x.outcome = OutError;
    endcase

    if (x.d_valid && x.d_kind inside {DataWriteRmw, DataAtomic}) begin
      busy_list.push_back('{bank: b, set: set, way: x.d_way, cyc: cycle});
    end
    return x;
  endfunction

  // ===========================================================================
  // Compare T2 outputs
  // ===========================================================================
  task automatic check_t2(int b, pipe_op_t op, expect_t x);
    data_op_t d;
    string    who;
    d = tag_data_op_t2[b];
    who = $sformatf("bank %0d op %s addr %h src %0d port %0d", b, op.kind.name(), op.addr, op.src,
                    op.port);
    if (d.valid !== x.d_valid)
      fail($sformatf("%s: data op valid %0b exp %0b", who, d.valid, x.d_valid));
    if (x.d_valid) begin
      if (d.kind !== x.d_kind)
        fail($sformatf("%s: data kind %s exp %s", who, d.kind.name(), x.d_kind.name()));
      if (x.d_kind != DataPull && int'(d.way) != x.d_way)
        fail($sformatf("%s: data way %0d exp %0d", who, d.way, x.d_way));
      if (x.d_kind == DataVictim && int'(d.evict) != x.d_evict)
        fail($sformatf("%s: data evict", who));
      if (x.d_kind == DataPull && int'(d.pull) != x.d_pull) fail($sformatf("%s: data pull", who));
    end
  endtask

  // The allocation, merge and eviction records leave one cycle after T2
  task automatic check_records(int b, pipe_op_t op, expect_t x);
    trk_alloc_t   a;
    evict_alloc_t e;
    evict_snoop_t s;
    string        who;
    a = tag_mshr_alloc_t3[b];
    e = tag_evict_alloc_t3[b];
    s = tag_evict_snoop_t3[b];
    who = $sformatf("bank %0d op %s addr %h src %0d port %0d", b, op.kind.name(), op.addr, op.src,
                    op.port);
    if (a.valid !== x.a_valid)
      fail($sformatf("%s: alloc valid %0b exp %0b", who, a.valid, x.a_valid));
    if (x.a_valid) begin
      if (a.kind !== x.a_kind)
        fail($sformatf("%s: alloc kind %s exp %s", who, a.kind.name(), x.a_kind.name()));
      if (a.cacheable !== x.a_cacheable || a.upgrade !== x.a_upgrade || a.pull_valid !== x.a_pull_valid)
        fail($sformatf("%s: alloc flags", who));
      if (x.a_cacheable && int'(a.way) != x.a_way)
        fail($sformatf("%s: alloc way %0d exp %0d", who, a.way, x.a_way));
      if (int'(a.trk) != x.a_trk) fail($sformatf("%s: alloc trk %0d exp %0d", who, a.trk, x.a_trk));
      if (x.a_pull_valid && int'(a.pull) != x.a_pull)
        fail($sformatf("%s: alloc pull %0d exp %0d", who, a.pull, x.a_pull));
      if (a.addr !== op.addr) fail($sformatf("%s: alloc addr", who));
    end
    if (tag_mshr_merge_t3[b].valid !== x.m_valid)
      fail($sformatf("%s: merge valid %0b exp %0b", who, tag_mshr_merge_t3[b].valid, x.m_valid));
    if (x.m_valid && (int'(tag_mshr_merge_t3[b].trk) != x.trk || tag_mshr_merge_t3[b].port !== op.port))
      fail($sformatf(
           "%s: merge names tracker %0d port %0d",
           who,
           tag_mshr_merge_t3[b].trk,
           tag_mshr_merge_t3[b].port
           ));
    if (e.valid !== x.e_valid)
      fail($sformatf("%s: evict alloc valid %0b exp %0b", who, e.valid, x.e_valid));
    if (x.e_valid) begin
      if (e.addr !== x.e_addr || e.state !== x.e_state || int'(e.part) != x.e_part ||
          e.flush !== x.e_flush || int'(e.evict) != x.e_evict)
        fail($sformatf("%s: evict alloc fields addr %h exp %h", who, e.addr, x.e_addr));
    end
    if (s.valid !== x.s_valid)
      fail($sformatf("%s: evict snoop valid %0b exp %0b", who, s.valid, x.s_valid));
    if (x.s_valid) begin
      if (s.fwd !== x.s_fwd || s.invalidate !== x.s_invalidate || int'(s.evict) != x.s_evict)
        fail($sformatf("%s: evict snoop fields", who));
    end
  endtask

  task automatic check_t3(int b, pipe_op_t op, expect_t x);
    outcome_t    o;
    perf_event_t perf;
    string       who;
    o = tag_outcome_t3[b];
    who = $sformatf("bank %0d op %s addr %h src %0d port %0d", b, op.kind.name(), op.addr, op.src,
                    op.port);
    if (o.valid !== 1'b1) fail($sformatf("%s: outcome missing", who));
    if (o.outcome !== x.outcome)
      fail($sformatf("%s: outcome %s exp %s", who, o.outcome.name(), x.outcome.name()));
    if (x.outcome inside {OutParkTrk, OutOwned} && int'(o.trk) != x.trk)
      fail($sformatf("%s: outcome trk %0d exp %0d", who, o.trk, x.trk));
    if (o.credit_return !== x.credit_return)
      fail($sformatf("%s: credit return %0b exp %0b", who, o.credit_return, x.credit_return));
    if (o.retry_both_groups !== x.retry_both) fail($sformatf("%s: retry both groups", who));
    if (o.hit !== x.hit || o.miss !== x.miss) fail($sformatf("%s: hit/miss flags", who));
    if (x.outcome == OutSnoopDone &&
        (o.prior_state !== x.prior || o.final_state !== x.final_state || o.fwd_data !== x.fwd))
      fail($sformatf(
           "%s: snoop answer %s %s %0b exp %s %s %0b",
           who,
           o.prior_state.name(),
           o.final_state.name(),
           o.fwd_data,
           x.prior.name(),
           x.final_state.name(),
           x.fwd
           ));
    if (o.src !== op.src || o.port !== op.port || o.addr !== op.addr)
      fail($sformatf("%s: outcome echo", who));

    // Counter events: requester for hits and misses, owner for snoops and evictions
    perf = tag_csr_perf_t3[b];
    if (perf.hit !== x.hit || perf.miss !== x.miss || perf.evict !== x.e_valid ||
        perf.snoop !== x.snoop)
      fail($sformatf(
           "%s: perf event hit %0b miss %0b evict %0b snoop %0b exp %0b %0b %0b %0b",
           who,
           perf.hit,
           perf.miss,
           perf.evict,
           perf.snoop,
           x.hit,
           x.miss,
           x.e_valid,
           x.snoop
           ));
    if ((x.hit || x.miss) && int'(perf.part) != int'(op.part))
      fail($sformatf("%s: perf partition %0d exp requester %0d", who, perf.part, op.part));
    if ((x.e_valid || x.snoop) && int'(perf.owner_part) != x.owner)
      fail($sformatf("%s: perf owner %0d exp %0d", who, perf.owner_part, x.owner));
    if (x.e_valid && x.miss && x.owner != int'(op.part)) count_evicts_other++;
  endtask

  // ===========================================================================
  // Model effects of a T2 decision
  // ===========================================================================
  task automatic apply_t2(int b, pipe_op_t op, expect_t x);
    int t;
    int e;
    if (op.kind == OpSnoop && x.outcome == OutParkTrk) begin
      trk_m[x.trk].snooped = 1;
      last_park[b] = x.trk;
    end
    if (x.a_valid) begin
      last_trk[b]        = x.a_trk;
      last_trk_fresh[b]  = !x.a_reissue;
      last_trk_before[b] = trk_m[x.a_trk];
      if (x.a_pull_valid) last_pull[b] = x.a_pull;
    end
    if (x.e_valid) last_evict[b] = x.e_evict;
    if (x.s_valid) begin
      last_evict_snoop[b]  = x.s_evict;
      last_evict_before[b] = evict_m[x.s_evict];
    end
    if (x.m_valid) begin
      trk_m[x.trk].merged[int'(op.port)] = 1'b1;
      count_merges++;
    end
    if (x.a_valid && x.a_reissue) begin
      t = int'(op.trk);
      trk_m[t].kind = x.a_kind;
      trk_m[t].cacheable = 0;
      trk_m[t].go_seen = 0;
      trk_m[t].go_state = GoI;
      trk_m[t].phase = 0;
      trk_m[t].go_time = cycle + go_latency_min;
      trk_m[t].pull_valid = 1;
      trk_m[t].pull = int'(ref_pull_offer[b].pull);
      if (pull_busy[trk_m[t].pull]) fail("offered pull slot busy");
      pull_busy[trk_m[t].pull] = 1;
      count_reissues++;
    end else if (x.a_valid) begin
      t = int'(ref_trk_offer[b].trk);
      if (trk_m[t].live) fail($sformatf("offered tracker %0d is live", t));
      trk_m[t] = '0;
      trk_m[t].live = 1;
      trk_m[t].addr = op.addr;
      trk_m[t].in_cam = (x.a_kind != TrkCacheFlush);
      trk_m[t].kind = x.a_kind;
      trk_m[t].bank = b;
      trk_m[t].set = line_set(op.addr);
      trk_m[t].way = x.a_way;
      trk_m[t].cacheable = x.a_cacheable;
      trk_m[t].primary = op.kind;
      trk_m[t].port = int'(op.port);
      trk_m[t].from_port = (op.src == SrcPort);
      trk_m[t].part = int'(op.part);
      trk_m[t].credit = op.credit;
      trk_m[t].go_time = cycle + go_latency_min +
          int'($urandom_range(go_latency_max - go_latency_min));
      trk_m[t].phase = 0;
      trk_m[t].pull_valid = x.a_pull_valid;
      trk_m[t].pull = int'(ref_pull_offer[b].pull);
      if (x.a_pull_valid) begin
        if (pull_busy[trk_m[t].pull]) fail("offered pull slot busy");
        pull_busy[trk_m[t].pull] = 1;
      end
      count_allocs++;
      if (count_alloc_by_addr.exists(op.addr)) count_alloc_by_addr[op.addr]++;
      else count_alloc_by_addr[op.addr] = 1;
    end
    if (x.e_valid) begin
      e = int'(ref_evict_offer[b].evict);
      if (evict_m[e].live) fail("offered eviction entry live");
      evict_m[e] = '0;
      evict_m[e].live = 1;
      evict_m[e].addr = x.e_addr;
      evict_m[e].state = x.e_state;
      evict_m[e].go_time = cycle + 3 + int'($urandom_range(20));
      evict_m[e].rel_time = evict_m[e].go_time + 1 + int'($urandom_range(6));
      count_evicts++;
    end
    if (x.s_valid) begin
      evict_m[x.s_evict].fwd_done |= x.s_fwd;
      evict_m[x.s_evict].state = x.final_state;
    end
  endtask

  // ===========================================================================
  // Tracker lifecycle
  // ===========================================================================
  task automatic release_trk(int t);
    trk_m[t].live = 0;
    trk_released[t] = 1;
    bank_released[trk_m[t].bank] = 1;
    if (trk_m[t].credit) credit_queue.push_back('{valid: 1'b1, part: part_idx_t'(trk_m[t].part)});
    if (trk_m[t].pull_valid) pull_busy[trk_m[t].pull] = 0;
  endtask

  task automatic wake_port(int t, bit done);
    int p;
    p = trk_m[t].port;
    if (!trk_m[t].from_port) return;
    if (port_phase[p] != PortWaitWake) fail($sformatf("wake for port %0d not waiting", p));
    if (done) begin
      port_phase[p] = PortIdle;
      port_done_count[p]++;
      port_last_done[p] = cycle;
    end else begin
      // a quarter of the replays stand in for those a parked snoop waits for
      port_cur[p].req.replay = 1;
      port_cur[p].req.urgent = ($urandom_range(3) == 0);
      port_cur[p].req.trk = trk_idx_t'(t);
      port_phase[p] = PortPresent;
    end
  endtask

  // Merged request of port q woken to replay, or sent back as a new request
  task automatic wake_merged(int t, int q, bit back);
    if (port_phase[q] != PortWaitWake) fail($sformatf("merge wake for port %0d not waiting", q));
    port_cur[q].req.replay = !back;
    port_cur[q].req.trk = back ? '0 : trk_idx_t'(t);
    port_phase[q] = PortPresent;
    if (back) trk_m[t].merged[q] = 0;
  endtask

  // Tracker with merged requests, all served or gone back: its line stays
  // pending until the settle reaches F2 a few cycles later
  task automatic settle(int t);
    int b;
    int at;
    b  = trk_m[t].bank;
    at = cycle + 2 + int'($urandom_range(3));
    if (settle_time[b].size() != 0 && settle_time[b][$] > at) at = settle_time[b][$];
    trk_m[t].phase = 7;
    settle_trk[b].push_back(t);
    settle_time[b].push_back(at);
  endtask

  task automatic mshr_step();
    go_state_e go;
    int        t;
    for (int i = 0; i < NumTrackers; i++) begin
      if (trk_m[i].live && trk_m[i].phase == 0 && cycle >= trk_m[i].go_time) begin
        unique case (trk_m[i].kind)
          TrkRdShared: go = GoS;
          TrkRdAny: go = go_state_e'($urandom_range(3, 1));
          TrkRdOwn, TrkRdOwnNoData: go = ($urandom_range(1) != 0) ? GoM : GoE;
          default: go = GoI;
        endcase
        if (inject_errors && trk_m[i].cacheable && $urandom_range(99) < 6) begin
          go = ($urandom_range(1) != 0) ? GoErr : GoI;
        end
        if (go_force_valid && trk_m[i].addr == go_force_addr) go = go_force_state;
        trk_m[i].go_seen  = 1;
        trk_m[i].go_state = go;
        if (trk_m[i].cacheable) begin
          trk_m[i].phase = 1;
          fill_queue[trk_m[i].bank].push_back(i);
        end else begin
          trk_m[i].phase   = 4;
          trk_m[i].f2_time = cycle + 1 + int'($urandom_range(3));
        end
      end
      if (trk_m[i].live && trk_m[i].phase == 4 && cycle >= trk_m[i].f2_time) begin
        release_trk(i);
        if (trk_m[i].kind inside {TrkClFlush, TrkCacheFlush}) begin
          if (flush_busy && flush_phase == 3 && flush_trk == i) flush_busy = 0;
        end else begin
          wake_port(i, 1);
        end
      end
    end

    // Last cycle's F2, applied by the tag pipeline from this cycle on, and the
    // release of its tracker, which the tracker search shows from this cycle too
    for (int b = 0; b < NumBanks; b++) begin
      if (f2_done_fill[b].valid) begin
        t = f2_done_trk[b];
        if (!f2_done_fill[b].pending_only) begin
          ref_state[b][trk_m[t].set][trk_m[t].way] = f2_done_fill[b].state;
        end
        ref_pend[b][trk_m[t].set][trk_m[t].way] = f2_done_fill[b].keep;
        if (f2_done_fill[b].pending_only) begin
          release_trk(t);
        end else if (f2_done_fill[b].keep && trk_m[t].primary == OpRead && trk_m[t].merged == 0) begin
          // the tracker is released, and its line stays pending for the read
          release_trk(t);
          wake_port(t, 0);
        end else if (f2_done_fill[b].keep) begin
          trk_m[t].phase = 3;
          wake_port(t, 0);
        end else if (trk_m[t].go_state == GoI && trk_m[t].primary == OpWrite &&
                     trk_m[t].kind inside {TrkRdOwn, TrkRdOwnNoData}) begin
          // re-issue of the write on the same tracker; merged requests go back
          trk_m[t].phase = 5;
          for (int q = 0; q < NumPorts; q++) begin
            if (trk_m[t].merged[q]) wake_merged(t, q, 1);
          end
          wake_port(t, 0);
        end else begin
          for (int q = 0; q < NumPorts; q++) begin
            if (trk_m[t].merged[q]) wake_merged(t, q, 1);
          end
          release_trk(t);
          wake_port(t, !(trk_m[t].go_state inside {GoS, GoE, GoM}));
        end
      end
    end

    // fill F2 for grants three cycles ago
    for (int b = 0; b < NumBanks; b++) begin
      mshr_tag_fill_f2[b] = '0;
      if (fill_f2_time[b].size() != 0 && fill_f2_time[b][0] == cycle) begin
        void'(fill_f2_time[b].pop_front());
        t = fill_f2_trk[b].pop_front();
        mshr_tag_fill_f2[b].valid = 1;
        mshr_tag_fill_f2[b].set = set_idx_t'(trk_m[t].set);
        mshr_tag_fill_f2[b].way = way_idx_t'(trk_m[t].way);
        use_port(b, trk_m[t].way / 4, cycle, "fill");
        if (trk_m[t].go_state inside {GoS, GoE, GoM}) begin
          mshr_tag_fill_f2[b].state = (trk_m[t].go_state == GoS) ? MesiS :
                                      (trk_m[t].go_state == GoE) ? MesiE : MesiM;
          // A read without merged requests is freed here and its port woken. A
          // quarter keep the line pending, as a reserve settle leaves it to the
          // read's replay, which must then be served from the pending way.
          mshr_tag_fill_f2[b].keep = (trk_m[t].primary != OpRead) || (trk_m[t].merged != 0) ||
                                     ($urandom_range(3) == 0);
        end else begin
          mshr_tag_fill_f2[b].state = MesiI;
          mshr_tag_fill_f2[b].keep  = 0;
        end
        f2_done_trk[b] = t;
      end
      // The settle clears only the pending bit; the state sent is noise
      if (!mshr_tag_fill_f2[b].valid && settle_time[b].size() != 0 && settle_time[b][0] <= cycle) begin
        void'(settle_time[b].pop_front());
        t = settle_trk[b].pop_front();
        mshr_tag_fill_f2[b].valid        = 1;
        mshr_tag_fill_f2[b].set          = set_idx_t'(trk_m[t].set);
        mshr_tag_fill_f2[b].way          = way_idx_t'(trk_m[t].way);
        mshr_tag_fill_f2[b].state        = mesi_e'($urandom_range(3));
        mshr_tag_fill_f2[b].keep         = 0;
        mshr_tag_fill_f2[b].pending_only = 1;
        count_settles++;
        f2_done_trk[b] = t;
      end
      f2_done_fill[b] = mshr_tag_fill_f2[b];
      mshr_arb_fill_req[b] = fill_queue[b].size() != 0;
      mshr_arb_fill_group[b] = (fill_queue[b].size() != 0) ? (trk_m[fill_queue[b][0]].way >= 4) : 1'b0;
    end

    for (int r = 0; r <= NumBanks; r++) begin
      mshr_arb_credit[r] = '0;
      if (credit_queue.size() != 0) begin
        mshr_arb_credit[r] = credit_queue.pop_front();
        held[int'(mshr_arb_credit[r].part)]--;
      end
    end
  endtask

  task automatic evict_step();
    for (int e = 0; e < NumEvictEntries; e++) begin
      if (evict_m[e].live && !evict_m[e].go_seen && cycle >= evict_m[e].go_time)
        evict_m[e].go_seen = 1;
      if (evict_m[e].live && cycle >= evict_m[e].rel_time) begin
        evict_m[e].live = 0;
        evict_released  = 1;
      end
    end
  endtask

  // Each bank gets two free indices. When the bank took an index in the
  // previous cycle, half the time that index is repeated as candidate 0, as a
  // provider that counts the take only at T3 would do, and the unit must then
  // take candidate 1.
  task automatic make_offers();
    bit used_trk[NumTrackers];
    bit used_ev[NumEvictEntries];
    bit used_pull[NumPullSlots];
    for (int t = 0; t < NumTrackers; t++) used_trk[t] = 0;
    for (int e = 0; e < NumEvictEntries; e++) used_ev[e] = 0;
    for (int s = 0; s < NumPullSlots; s++) used_pull[s] = 0;
    for (int b = 0; b < NumBanks; b++) begin
      bit repeat_trk;
      bit repeat_ev;
      bit repeat_pull;
      int c;
      mshr_tag_offer[b] = '0;
      evict_tag_offer[b] = '0;
      evict_tag_pull_offer[b] = '0;
      repeat_trk  = last_trk[b] >= 0 && last_trk_fresh[b] && $urandom_range(1) == 0;
      repeat_ev   = last_evict[b] >= 0 && $urandom_range(1) == 0;
      repeat_pull = last_pull[b] >= 0 && $urandom_range(1) == 0;

      if (int'($urandom_range(99)) >= offer_withhold_pct) begin
        c = 0;
        if (repeat_trk) begin
          mshr_tag_offer[b].cand[0].valid = 1;
          mshr_tag_offer[b].cand[0].trk = trk_idx_t'(last_trk[b]);
          c = 1;
        end
        for (int t = 0; t < NumTrackers && c < 2; t++) begin
          if (!trk_m[t].live && !used_trk[t]) begin
            mshr_tag_offer[b].cand[c].valid = 1;
            mshr_tag_offer[b].cand[c].trk = trk_idx_t'(t);
            used_trk[t] = 1;
            c++;
          end
        end
      end
      ref_trk_offer[b] = repeat_trk ? mshr_tag_offer[b].cand[1] : mshr_tag_offer[b].cand[0];

      if (!evict_blocked && int'($urandom_range(99)) >= offer_withhold_pct) begin
        logic [MaxPartitions-1:0] ok;
        ok = evict_part_ok;
        if (evict_part_random && $urandom_range(9) == 0) ok &= MaxPartitions'($urandom);
        c = 0;
        if (repeat_ev) begin
          evict_tag_offer[b].cand[0].valid = 1;
          evict_tag_offer[b].cand[0].evict = evict_idx_t'(last_evict[b]);
          c = 1;
        end
        for (int e = 0; e < NumEvictEntries && c < 2; e++) begin
          if (!evict_m[e].live && !used_ev[e]) begin
            evict_tag_offer[b].cand[c].valid = 1;
            evict_tag_offer[b].cand[c].evict = evict_idx_t'(e);
            used_ev[e] = 1;
            c++;
          end
        end
        evict_tag_offer[b].cand[0].part_ok = ok;
        evict_tag_offer[b].cand[1].part_ok = ok;
      end
      ref_evict_offer[b] = repeat_ev ? evict_tag_offer[b].cand[1] : evict_tag_offer[b].cand[0];

      if (int'($urandom_range(99)) >= offer_withhold_pct) begin
        c = 0;
        if (repeat_pull) begin
          evict_tag_pull_offer[b].cand[0].valid = 1;
          evict_tag_pull_offer[b].cand[0].pull = pull_idx_t'(last_pull[b]);
          c = 1;
        end
        for (int s = 0; s < NumPullSlots && c < 2; s++) begin
          if (!pull_busy[s] && !used_pull[s]) begin
            evict_tag_pull_offer[b].cand[c].valid = 1;
            evict_tag_pull_offer[b].cand[c].pull = pull_idx_t'(s);
            used_pull[s] = 1;
            c++;
          end
        end
        evict_tag_pull_offer[b].cand[0].part_ok = '1;
        evict_tag_pull_offer[b].cand[1].part_ok = '1;
      end
      ref_pull_offer[b] = repeat_pull ? evict_tag_pull_offer[b].cand[1] :
                                        evict_tag_pull_offer[b].cand[0];
    end
  endtask

  // ===========================================================================
  // Requesters
  // ===========================================================================
  function automatic port_item_t random_item(int p);
    port_item_t item;
    int         roll;
    item = '0;
    roll = int'($urandom_range(99));
    item.req.kind = (roll < 50) ? OpRead : (roll < 85) ? OpWrite : OpAtomic;
    item.req.addr = make_line(int'($urandom_range(random_tags - 1)), int'($urandom_range(3)),
                              int'($urandom_range(3)));
    item.req.alloc = ($urandom_range(9) != 0);
    item.req.full = (item.req.kind == OpWrite) && ($urandom_range(2) == 0);
    item.req.slot = port_slot_t'($urandom);
    item.req.amo = amo_op_t'($urandom);
    item.wdata = {16{$urandom}};
    item.wstrb = item.req.full ? '1 : line_strb_t'({$urandom, $urandom});
    item.not_before = 0;
    item.tagid = -1;
    return item;
  endfunction

  task automatic port_outcome(int p, outcome_t o, int pick);
    port_log.push_back('{cyc: cycle, pick_cyc: pick, port: p, tagid: port_cur[p].tagid,
                       outcome: o.outcome, retry_both: o.retry_both_groups, hit: o.hit,
                       replay: port_cur[p].req.replay, trk: o.trk});
    if (port_phase[p] != PortWaitOutcome) fail($sformatf("outcome for port %0d not waiting", p));
    port_cur[p].req.urgent = 0;
    unique case (o.outcome)
      OutDone: begin
        port_phase[p] = PortIdle;
        port_done_count[p]++;
        port_last_done[p] = cycle;
        if (port_cur[p].req.replay && trk_m[int'(port_cur[p].req.trk)].live &&
            trk_m[int'(port_cur[p].req.trk)].addr == port_cur[p].req.addr) begin
          int t;
          t = int'(port_cur[p].req.trk);
          if (trk_m[t].phase == 3 && trk_m[t].merged == 0) begin
            release_trk(t);
          end else if (trk_m[t].phase == 3) begin
            // primary done: merged requests replay, and a fifth of the merged
            // reads find no return slot and go back; the line stays pending
            // until the tracker settles
            trk_m[t].phase = 6;
            trk_m[t].woken = 1;
            for (int q = 0; q < NumPorts; q++) begin
              if (trk_m[t].merged[q]) begin
                bit back;
                back = port_cur[q].req.kind == OpRead && $urandom_range(4) == 0;
                if (back) count_merge_backs++;
                wake_merged(t, q, back);
              end
            end
            if (trk_m[t].merged == 0) settle(t);
          end else if (trk_m[t].phase == 6 && trk_m[t].merged[p]) begin
            trk_m[t].merged[p] = 0;
            if (trk_m[t].merged == 0) settle(t);
          end
        end
      end
      OutOwned: port_phase[p] = PortWaitWake;
      OutParkTrk: begin
        port_phase[p] = PortParkTrk;
        port_park_trk[p] = int'(o.trk);
        if (!trk_m[int'(o.trk)].live) port_phase[p] = PortPresent;
      end
      OutParkEvict: begin
        port_phase[p] = PortParkEvict;
        port_park_until[p] = cycle + 64;
      end
      OutParkSet, OutParkFlush: begin
        port_phase[p] = PortParkTimed;
        port_park_until[p] = cycle + 16;
      end
      OutRetry: begin
        port_phase[p] = PortPresent;
        if (o.retry_both_groups) port_cur[p].req.both_groups = 1;
        else if (port_cur[p].req.replay) port_cur[p].req.replay = 0;
      end
      default:  fail($sformatf("port %0d unexpected outcome %s", p, o.outcome.name()));
    endcase
  endtask

  task automatic port_drive();
    for (int p = 0; p < NumPorts; p++) begin
      if (port_phase[p] == PortParkTrk && trk_released[port_park_trk[p]])
        port_phase[p] = PortPresent;
      if (port_phase[p] == PortParkEvict && (evict_released || cycle >= port_park_until[p]))
        port_phase[p] = PortPresent;
      if (port_phase[p] == PortParkTimed && (cycle >= port_park_until[p] || bank_released[line_bank(
              port_cur[p].req.addr
          )]))
        port_phase[p] = PortPresent;
      if (port_phase[p] == PortIdle) begin
        if (port_queue[p].size() != 0) begin
          if (cycle >= port_queue[p][0].not_before) begin
            port_cur[p]   = port_queue[p].pop_front();
            port_phase[p] = PortPresent;
          end
        end else if (port_random && $urandom_range(3) != 0) begin
          port_cur[p]   = random_item(p);
          port_phase[p] = PortPresent;
        end
      end
      port_arb_req_valid[p] = (port_phase[p] == PortPresent);
      port_arb_req[p] = port_cur[p].req;
      port_arb_req_wdata[p] = port_cur[p].wdata;
      port_arb_req_wstrb[p] = port_cur[p].wstrb;
    end
  endtask

  task automatic snoop_outcome(int b, outcome_t o);
    snoop_log.push_back(o);
    snoop_log_pick.push_back(snoop_pick_cyc[b]);
    if (!snoop_busy[b] || snoop_phase[b] != 2) fail("snoop outcome without snoop");
    if (o.outcome == OutSnoopDone) begin
      snoop_busy[b] = 0;
      count_snoops++;
    end else if (o.outcome == OutParkTrk) begin
      snoop_phase[b] = 3;
      snoop_park_trk[b] = int'(o.trk);
      if (!trk_m[int'(o.trk)].live) snoop_phase[b] = 1;
    end else begin
      fail($sformatf("snoop outcome %s", o.outcome.name()));
    end
  endtask

  function automatic bit line_snooped(line_addr_t addr);
    for (int b = 0; b < NumBanks; b++) begin
      if (snoop_busy[b] && snoop_cur[b].op.addr == addr) return 1;
    end
    return 0;
  endfunction

  task automatic snoop_drive();
    pipe_op_t op;
    for (int b = 0; b < NumBanks; b++) begin
      if (snoop_busy[b] && snoop_phase[b] == 3 && trk_released[snoop_park_trk[b]])
        snoop_phase[b] = 1;
      if (!snoop_busy[b]) begin
        if (snoop_queue[b].size() != 0) begin
          if (cycle >= snoop_queue[b][0].not_before) begin
            snoop_cur[b]   = snoop_queue[b].pop_front();
            snoop_busy[b]  = 1;
            snoop_phase[b] = 1;
          end
        end else if (snoop_random && $urandom_range(99) < 6) begin
          op = '0;
          op.valid = 1;
          op.src = SrcSnoop;
          op.kind = OpSnoop;
          op.addr = make_line(int'($urandom_range(3)), int'($urandom_range(3)), b);
          op.snp_opcode = h2d_snp_opcode_e'($urandom_range(2));
          op.uqid = host_id_t'(snoop_seq);
          op.snp_idx = snoop_idx_t'(snoop_seq);
          snoop_seq++;
          if (!line_snooped(op.addr)) begin
            snoop_cur[b]   = '{op: op, not_before: 0};
            snoop_busy[b]  = 1;
            snoop_phase[b] = 1;
          end
        end
      end
      snp_arb_op[b] = '0;
      if (snoop_busy[b] && snoop_phase[b] == 1) snp_arb_op[b] = snoop_cur[b].op;
    end
  endtask

  task automatic flush_outcome(outcome_t o);
    if (!flush_busy || flush_phase != 2) fail("flush outcome without flush");
    count_flush++;
    unique case (o.outcome)
      OutDone: flush_busy = 0;
      OutOwned: begin
        flush_phase = 3;
        flush_trk   = int'(o.trk);
      end
      OutParkTrk, OutParkSet, OutParkEvict, OutRetry: begin
        // a CLFlush refused while its line is held evicts the line first
        if (o.outcome == OutParkSet && flush_cur.kind == OpClFlush) begin
          flush_queue.push_front(flush_cur);
          flush_cur.kind = OpFlushAddr;
        end
        flush_phase = 4;
        flush_until = cycle + 8;
      end
      default: fail($sformatf("flush outcome %s", o.outcome.name()));
    endcase
  endtask

  task automatic flush_drive();
    pipe_op_t op;
    int       roll;
    if (flush_busy && flush_phase == 4 && cycle >= flush_until) flush_phase = 1;
    if (!flush_busy) begin
      if (flush_queue.size() != 0) begin
        flush_cur   = flush_queue.pop_front();
        flush_busy  = 1;
        flush_phase = 1;
      end else if (flush_random && $urandom_range(99) < 2) begin
        op = '0;
        op.valid = 1;
        op.src = SrcFlush;
        roll = int'($urandom_range(99));
        op.kind = (roll < 45) ? OpFlushWay : (roll < 85) ? OpFlushAddr :
                  (roll < 95) ? OpClFlush : OpCacheFlush;
        op.addr =
            make_line(int'($urandom_range(3)), int'($urandom_range(3)), int'($urandom_range(3)));
        op.part = part_idx_t'($urandom_range(NumPartitions - 1));
        op.alloc = ($urandom_range(3) == 0);
        op.flush_set = set_idx_t'($urandom_range(3));
        op.flush_way = way_idx_t'($urandom_range(7));
        flush_cur = op;
        flush_busy = 1;
        flush_phase = 1;
      end
    end
    csr_arb_flush_op = '0;
    if (flush_busy && flush_phase == 1) csr_arb_flush_op = flush_cur;
  endtask

  // ===========================================================================
  // Cycle: registered outputs, model steps, input drive
  // ===========================================================================
  // Search result of tracker t seen through its model entry m
  function automatic trk_lookup_t trk_view(int t, pipe_op_t op, trk_model_t m, bit snooped);
    trk_lookup_t l;
    l = '0;
    l.hit = 1;
    l.trk = trk_idx_t'(t);
    l.kind = m.kind;
    l.go_seen = m.go_seen;
    l.go_state = m.go_state;
    // Merge table of the tracker stand-in: reads into the four reads for
    // ownership or sharing, writes and atomics into RdOwn and RdOwnNoData,
    // same partition, before the fill and with no snoop parked
    l.accepts_merge = m.phase == 0 && m.from_port && m.part == int'(op.part) && !snooped &&
                      ((op.kind == OpRead &&
                        m.kind inside {TrkRdShared, TrkRdAny, TrkRdOwn, TrkRdOwnNoData}) ||
                       (op.kind inside {OpWrite, OpAtomic} && m.kind inside {TrkRdOwn, TrkRdOwnNoData}));
    return l;
  endfunction

  function automatic trk_member_t member_view(int t, pipe_op_t op, trk_model_t m);
    trk_member_t r;
    bit          primary;
    bit          member;
    r = '0;
    primary = m.phase inside {3, 5} && m.port == int'(op.port);
    member = m.phase == 6 && m.merged[int'(op.port)];
    r.own = primary || member;
    r.last = primary && m.merged == 0;
    return r;
  endfunction

  bit debug;

  task automatic cycle_begin();
    if (debug) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (arb_tag_op_i[b].valid)
          $display(
              "[%0d] I  b%0d %s %h port %0d replay %0d",
              cycle,
              b,
              arb_tag_op_i[b].kind.name(),
              arb_tag_op_i[b].addr,
              arb_tag_op_i[b].port,
              arb_tag_op_i[b].replay
          );
        if (tag_outcome_t3[b].valid)
          $display(
              "[%0d] T3 b%0d %s %s trk %0d",
              cycle,
              b,
              tag_outcome_t3[b].kind.name(),
              tag_outcome_t3[b].outcome.name(),
              tag_outcome_t3[b].trk
          );
        if (pipe_t1[b].valid)
          $display(
              "[%0d] offer b%0d %0d %0d credit %0d",
              cycle,
              b,
              ref_trk_offer[b].valid,
              ref_trk_offer[b].trk,
              pipe_t1[b].credit
          );
      end
      for (int p = 0; p < NumPorts; p++)
      $display(
          "[%0d] port %0d phase %s valid %0d", cycle, p, port_phase[p].name(), port_arb_req_valid[p]
      );
    end
    for (int t = 0; t < NumTrackers; t++) trk_released[t] = 0;
    for (int b = 0; b < NumBanks; b++) bank_released[b] = 0;
    evict_released = 0;

    // outcomes of the ops decided last cycle
    for (int b = 0; b < NumBanks; b++) begin
      if (op_t3[b].valid) begin
        check_t3(b, op_t3[b], expect_t3[b]);
        check_records(b, op_t3[b], expect_t3[b]);
        if (tag_outcome_t3[b].credit_return) held[int'(tag_outcome_t3[b].part)]--;
        if (op_t3[b].src == SrcPort)
          port_outcome(int'(op_t3[b].port), tag_outcome_t3[b], pick_t3[b]);
        else if (op_t3[b].src == SrcSnoop) snoop_outcome(b, tag_outcome_t3[b]);
        else flush_outcome(tag_outcome_t3[b]);
      end else if (tag_outcome_t3[b].valid || tag_mshr_alloc_t3[b].valid ||
                   tag_mshr_merge_t3[b].valid || tag_evict_alloc_t3[b].valid ||
                   tag_evict_snoop_t3[b].valid) begin
        fail($sformatf("bank %0d outcome or record without op", b));
      end
    end

    // pipeline tracking, with the line hold compared at T1
    csr_tag_flush_hold = hold_next;
    csr_tag_flush_addr = hold_addr_next;
    for (int b = 0; b < NumBanks; b++) begin
      pipe_t2[b] = pipe_t1[b];
      pick_t2[b] = pick_t1[b];
      held_t2[b] = held_t1[b];
      pipe_t1[b] = pipe_i[b];
      pick_t1[b] = pick_i[b];
      held_t1[b] = hold_next && pipe_t1[b].src == SrcPort && !pipe_t1[b].replay &&
                   pipe_t1[b].addr == hold_addr_next;
      pipe_i[b]  = arb_tag_op_i[b];
      pick_i[b]  = cycle - 1;
      if (arb_tag_op_i[b].valid) begin
        count_ops++;
        if (arb_tag_op_i[b].credit) held[int'(arb_tag_op_i[b].part)]++;
        if (arb_tag_op_i[b].src == SrcPort) port_unpicked[int'(arb_tag_op_i[b].port)] = 0;
      end
    end

    // a flush picked over a port request that was already waiting in its bank
    for (int b = 0; b < NumBanks; b++) begin
      if (arb_tag_op_i[b].valid && arb_tag_op_i[b].src == SrcFlush) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (port_unpicked[p] && port_accept_cyc[p] < cycle - 1 && line_bank(
                  port_cur[p].req.addr
              ) == b)
            flush_over_port++;
        end
      end
    end

    mshr_step();
    evict_step();
    make_offers();

    // T2 lookups, with this cycle's releases already applied. The reference
    // view holds every decision so far; the unit inputs leave out the bank's
    // decision of the previous cycle.
    for (int b = 0; b < NumBanks; b++) begin
      int t;
      int e;
      ref_trk_lookup[b]   = '0;
      ref_trk_member[b]   = '0;
      ref_evict_lookup[b] = '0;
      mshr_tag_lookup_t2[b]  = '0;
      mshr_tag_member_t2[b]  = '0;
      evict_tag_lookup_t2[b] = '0;
      if (pipe_t2[b].valid) begin
        t = trk_cam(pipe_t2[b].addr);
        e = evict_cam(pipe_t2[b].addr);
        if (t >= 0) begin
          ref_trk_lookup[b] = trk_view(t, pipe_t2[b], trk_m[t], trk_m[t].snooped);
          ref_trk_member[b] = member_view(t, pipe_t2[b], trk_m[t]);
          if (t == last_trk[b] && last_trk_fresh[b]) begin
            // allocated one ahead
          end else if (t == last_trk[b]) begin
            // re-issued one ahead
            mshr_tag_lookup_t2[b] = trk_view(t, pipe_t2[b], last_trk_before[b],
                                             last_trk_before[b].snooped);
            mshr_tag_member_t2[b] = member_view(t, pipe_t2[b], last_trk_before[b]);
          end else begin
            mshr_tag_lookup_t2[b] = trk_view(t, pipe_t2[b], trk_m[t],
                                             trk_m[t].snooped && t != last_park[b]);
            mshr_tag_member_t2[b] = ref_trk_member[b];
          end
        end
        if (e >= 0) begin
          ref_evict_lookup[b].hit = 1;
          ref_evict_lookup[b].evict = evict_idx_t'(e);
          ref_evict_lookup[b].go_seen = evict_m[e].go_seen;
          ref_evict_lookup[b].state = evict_m[e].state;
          ref_evict_lookup[b].fwd_done = evict_m[e].fwd_done;
          if (e != last_evict[b]) evict_tag_lookup_t2[b] = ref_evict_lookup[b];
          if (e == last_evict_snoop[b]) begin
            evict_tag_lookup_t2[b].state = last_evict_before[b].state;
            evict_tag_lookup_t2[b].fwd_done = last_evict_before[b].fwd_done;
          end
        end
      end
    end

    port_drive();
    snoop_drive();
    flush_drive();
  endtask

  // ===========================================================================
  // Cycle: handshakes and T2 decisions
  // ===========================================================================
  task automatic check_pick(int b, pipe_op_t op);
    part_cfg_t cfg;
    bit [1:0] groups;
    foreach (write_picks[i]) begin
      if (write_picks[i].bank == b && write_picks[i].addr == op.addr &&
          cycle - write_picks[i].cyc <= 8 && op.kind != OpFlushWay && op.kind != OpCacheFlush)
        fail($sformatf(
             "interlock: bank %0d line %h picked %0d cycles after a write",
             b,
             op.addr,
             cycle - write_picks[i].cyc
             ));
    end
    if (op.src == SrcPort) begin
      if (line_bank(op.addr) != b) fail("op in wrong bank");
      if (op.part !== csr_arb_port_part[int'(op.port)]) fail("op partition");
      if (op.credit !== !op.replay) fail("op credit flag");
      cfg = part_cfg[int'(op.part)];
      groups = {|cfg.way_mask[7:4], |cfg.way_mask[3:0]};
      if (port_cur[int'(op.port)].req.both_groups) groups = 2'b11;
      if (op.groups !== groups) fail($sformatf("op groups %b exp %b", op.groups, groups));
      if (op.kind inside {OpWrite, OpAtomic})
        write_picks.push_back('{addr: op.addr, cyc: cycle, bank: b});
    end else if (op.groups !== 2'b11) begin
      fail("snoop or flush op groups");
    end
  endtask

  task automatic cycle_end();
    expect_t x;
    // handshakes
    for (int p = 0; p < NumPorts; p++) begin
      if (arb_port_req_ready[p] && port_arb_req_valid[p]) begin
        port_phase[p] = PortWaitOutcome;
        port_accept_cyc[p] = cycle;
        port_unpicked[p] = 1;
        if (!port_arb_req[p].replay && port_arb_req[p].kind inside {OpRead, OpWrite, OpAtomic})
          credit_take_count[p]++;
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (arb_snp_ready[b]) begin
        if (!snp_arb_op[b].valid) fail("snoop ready without valid");
        snoop_phase[b] = 2;
        snoop_pick_cyc[b] = cycle;
      end
      if (mshr_arb_fill_req[b] && !arb_mshr_fill_grant[b] && !arb_snp_ready[b] && !rmw_near(
              b, int'(mshr_arb_fill_group[b]), cycle
          ))
        fail($sformatf("fill of bank %0d withheld with group %0d free", b, mshr_arb_fill_group[b]));
      if (arb_mshr_fill_grant[b]) begin
        if (!mshr_arb_fill_req[b]) fail("fill grant without request");
        fill_f2_trk[b].push_back(fill_queue[b].pop_front());
        fill_f2_time[b].push_back(cycle + 3);
      end
    end
    if (arb_csr_flush_ready && csr_arb_flush_op.valid) flush_phase = 2;

    // T2 decisions
    for (int b = 0; b < NumBanks; b++) begin
      op_t3[b]   = pipe_t2[b];
      pick_t3[b] = pick_t2[b];
      last_trk[b]         = -1;
      last_trk_fresh[b]   = 0;
      last_park[b]        = -1;
      last_evict[b]       = -1;
      last_evict_snoop[b] = -1;
      last_pull[b]        = -1;
      if (pipe_t2[b].valid) begin
        x = predict(
            b,
            pipe_t2[b],
            ref_trk_lookup[b].hit ? int'(ref_trk_lookup[b].trk) : -1,
            ref_evict_lookup[b].hit ? int'(ref_evict_lookup[b].evict) : -1
        );
        x.a_trk   = x.a_reissue ? int'(pipe_t2[b].trk) : int'(ref_trk_offer[b].trk);
        x.a_pull  = int'(ref_pull_offer[b].pull);
        x.e_evict = int'(ref_evict_offer[b].evict);
        check_t2(b, pipe_t2[b], x);
        apply_t2(b, pipe_t2[b], x);
        expect_t3[b] = x;
        if (x.d_valid && x.d_kind != DataPull) begin
          use_port(b, x.d_way / 4, cycle, "t2");
          if (x.d_kind inside {DataWriteRmw, DataAtomic}) use_port(b, x.d_way / 4, cycle + 5, "d5");
        end
        if (x.hit) count_hits++;
        if (x.outcome == OutParkSet) count_park_set++;
        if (x.retry_both) count_retry_groups++;
      end else begin
        if (tag_data_op_t2[b].valid) fail("T2 output without op");
      end
    end

    // I-stage ops just registered become visible next cycle; check the ones at I now
    for (int b = 0; b < NumBanks; b++) begin
      if (arb_tag_op_i[b].valid) begin
        check_pick(b, arb_tag_op_i[b]);
        note_rmw(b, arb_tag_op_i[b]);
      end
    end
    while (write_picks.size() != 0 && cycle - write_picks[0].cyc > 8)
      void'(write_picks.pop_front());
    while (busy_list.size() != 0 && cycle - busy_list[0].cyc > 5) void'(busy_list.pop_front());

    // credit limits
    begin
      int pool_used;
      int pool_size;
      pool_used = 0;
      pool_size = NumTrackers;
      for (int n = 0; n < NumPartitions; n++) pool_size -= int'(part_cfg[n].trk_reserve);
      for (int n = 0; n < NumPartitions; n++) begin
        if (held[n] > int'(part_cfg[n].trk_reserve) + int'(part_cfg[n].trk_pool_cap))
          fail($sformatf("partition %0d holds %0d credits", n, held[n]));
        if (held[n] > int'(part_cfg[n].trk_reserve))
          pool_used += held[n] - int'(part_cfg[n].trk_reserve);
        if (held[n] < 0) fail("credit count negative");
      end
      if (pool_used > pool_size) fail($sformatf("pool over-used %0d of %0d", pool_used, pool_size));
      if (pool_used > pool_used_max) pool_used_max = pool_used;
      for (int n = 0; n < NumPartitions; n++) begin
        if (held[n] > held_max[n]) held_max[n] = held[n];
        if (arb_csr_trk_full[n]) trk_full_count[n]++;
      end
    end

    // progress
    for (int p = 0; p < NumPorts; p++) begin
      if (port_phase[p] == PortParkTimed && part_cfg[int'(csr_arb_port_part[p])].no_alloc)
        port_last_done[p] = cycle;
      if (port_phase[p] != PortIdle && cycle - port_last_done[p] > StallLimit) begin
        for (int q = 0; q < NumPorts; q++)
        $display(
            "port %0d phase %s kind %s addr %h replay %0d trk %0d park %0d",
            q,
            port_phase[q].name(),
            port_cur[q].req.kind.name(),
            port_cur[q].req.addr,
            port_cur[q].req.replay,
            port_cur[q].req.trk,
            port_park_trk[q]
        );
        for (int t = 0; t < NumTrackers; t++)
        if (trk_m[t].live)
          $display(
              "trk %0d addr %h kind %s phase %0d port %0d go %0d %s way %0d",
              t,
              trk_m[t].addr,
              trk_m[t].kind.name(),
              trk_m[t].phase,
              trk_m[t].port,
              trk_m[t].go_seen,
              trk_m[t].go_state.name(),
              trk_m[t].way
          );
        fail($sformatf("port %0d made no progress, phase %s", p, port_phase[p].name()));
      end
    end
  endtask

  // ===========================================================================
  // Directed-test helpers
  // ===========================================================================
  int next_tagid = 0;

  task automatic push_req(int p, op_kind_e kind, line_addr_t addr, bit full, int not_before,
                          output int tagid);
    port_item_t item;
    item = '0;
    item.req.kind = kind;
    item.req.addr = addr;
    item.req.alloc = 1;
    item.req.full = full;
    item.wdata = {16{$urandom}};
    item.wstrb = full ? '1 : 64'hff;
    item.not_before = not_before;
    item.tagid = next_tagid;
    tagid = next_tagid;
    next_tagid++;
    port_queue[p].push_back(item);
  endtask

  task automatic push_snoop(int b, h2d_snp_opcode_e opcode, line_addr_t addr, int not_before);
    pipe_op_t op;
    op = '0;
    op.valid = 1;
    op.src = SrcSnoop;
    op.kind = OpSnoop;
    op.addr = addr;
    op.snp_opcode = opcode;
    op.uqid = host_id_t'(snoop_seq);
    op.snp_idx = snoop_idx_t'(snoop_seq);
    snoop_seq++;
    snoop_queue[b].push_back('{op: op, not_before: not_before});
  endtask

  function automatic bit all_idle();
    for (int p = 0; p < NumPorts; p++) begin
      if (port_phase[p] != PortIdle || port_queue[p].size() != 0) return 0;
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (snoop_busy[b] || snoop_queue[b].size() != 0) return 0;
    end
    if (flush_busy || flush_queue.size() != 0) return 0;
    return 1;
  endfunction

  function automatic bit all_quiet();
    if (!all_idle()) return 0;
    for (int t = 0; t < NumTrackers; t++) if (trk_m[t].live) return 0;
    for (int e = 0; e < NumEvictEntries; e++) if (evict_m[e].live) return 0;
    for (int b = 0; b < NumBanks; b++) begin
      if (pipe_i[b].valid || pipe_t1[b].valid || pipe_t2[b].valid || op_t3[b].valid || arb_tag_op_i[b].valid)
        return 0;
    end
    if (credit_queue.size() != 0) return 0;
    return 1;
  endfunction

  task automatic wait_quiet(string what);
    int start;
    start = cycle;
    while (!all_quiet()) begin
      @(posedge clk);
      if (cycle - start > 20000) fail($sformatf("%s did not drain", what));
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic port_log_t find_log(int tagid, int nth);
    int seen;
    seen = 0;
    foreach (port_log[i]) begin
      if (port_log[i].tagid == tagid) begin
        if (seen == nth) return port_log[i];
        seen++;
      end
    end
    begin
      port_log_t none;
      none = '0;
      none.outcome = OutError;
      none.tagid = -1;
      return none;
    end
  endfunction

  // first outcome other than a retry
  function automatic port_log_t first_decision(int tagid);
    port_log_t entry;
    for (int n = 0; n < 16; n++) begin
      entry = find_log(tagid, n);
      if (entry.outcome != OutRetry) return entry;
    end
    return entry;
  endfunction

  task automatic make_resident(int p, line_addr_t addr, bit dirty);
    int id;
    push_req(p, dirty ? OpWrite : OpRead, addr, 1, 0, id);
    wait_quiet("make_resident");
  endtask

  function automatic int find_way(line_addr_t addr);
    int b;
    int s;
    b = line_bank(addr);
    s = line_set(addr);
    for (int w = 0; w < NumWays; w++) begin
      if (ref_state[b][s][w] != MesiI && ref_line[b][s][w] == addr) return w;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================
  int reset_end;

  // Return every model and every bench-driven input to its reset value
  task automatic reset_bench();
    for (int p = 0; p < NumPorts; p++) begin
      port_arb_req_valid[p] = 0;
      port_arb_req[p] = '0;
      port_arb_req_wdata[p] = '0;
      port_arb_req_wstrb[p] = '0;
      port_phase[p] = PortIdle;
      port_cur[p] = '0;
      port_queue[p].delete();
      port_last_done[p] = cycle;
      port_unpicked[p] = 0;
    end
    for (int b = 0; b < NumBanks; b++) begin
      snp_arb_op[b] = '0;
      snoop_busy[b] = 0;
      snoop_queue[b].delete();
      mshr_arb_fill_req[b] = 0;
      mshr_arb_fill_group[b] = 0;
      mshr_tag_lookup_t2[b] = '0;
      mshr_tag_member_t2[b] = '0;
      mshr_tag_offer[b] = '0;
      last_trk[b] = -1;
      last_trk_fresh[b] = 0;
      last_park[b] = -1;
      last_evict[b] = -1;
      last_evict_snoop[b] = -1;
      last_pull[b] = -1;
      evict_tag_lookup_t2[b] = '0;
      evict_tag_offer[b] = '0;
      evict_tag_pull_offer[b] = '0;
      mshr_tag_fill_f2[b] = '0;
      fill_queue[b].delete();
      fill_f2_trk[b].delete();
      fill_f2_time[b].delete();
      settle_trk[b].delete();
      settle_time[b].delete();
      f2_done_fill[b] = '0;
      f2_done_trk[b]  = 0;
      pipe_i[b]  = '0;
      pipe_t1[b] = '0;
      pipe_t2[b] = '0;
      op_t3[b]   = '0;
      for (int g = 0; g < NumWayGroups; g++) begin
        for (int slot = 0; slot < 64; slot++) port_use_cyc[b][g][slot] = -1;
      end
      for (int s = 0; s < SetsPerBank; s++) begin
        ref_plru[b][s] = '0;
        for (int w = 0; w < NumWays; w++) begin
          ref_state[b][s][w] = MesiI;
          ref_pend[b][s][w]  = 0;
          ref_owner[b][s][w] = 0;
          ref_line[b][s][w]  = '0;
        end
      end
    end
    for (int r = 0; r <= NumBanks; r++) mshr_arb_credit[r] = '0;
    for (int t = 0; t < NumTrackers; t++) trk_m[t] = '0;
    for (int e = 0; e < NumEvictEntries; e++) evict_m[e] = '0;
    for (int s = 0; s < NumPullSlots; s++) pull_busy[s] = 0;
    for (int n = 0; n < NumPartitions; n++) held[n] = 0;
    credit_queue.delete();
    busy_list.delete();
    write_picks.delete();
    flush_busy = 0;
    flush_queue.delete();
    csr_arb_flush_op = '0;
  endtask

  // Called at a rising edge; the cycle loop stands still while rst_n is low
  task automatic begin_reset();
    #1 rst_n = 1'b0;
    reset_bench();
  endtask

  task automatic end_reset();
    repeat (6) @(posedge clk);
    #2 rst_n = 1'b1;
    reset_end = cycle;
  endtask

  // Port p alone in partition p, which holds the single way ways[p]
  task automatic single_way_parts(int ways[NumPorts]);
    for (int p = 0; p < NumPorts; p++) begin
      csr_arb_port_part[p] = part_idx_t'(p);
      part_cfg[p].way_mask = 8'(1 << ways[p]);
    end
  endtask

  // Misses that must allocate at once, queued for the first cycle after reset
  task automatic push_first_misses(int tag, int sets[NumPorts], int banks[NumPorts],
                                   output int ids[NumPorts]);
    for (int p = 0; p < NumPorts; p++) begin
      push_req(p, (p % 2 != 0) ? OpWrite : OpRead, make_line(tag, sets[p], banks[p]), 0, 0, ids[p]);
    end
  endtask

  task automatic check_first_misses(int ids[NumPorts], int ways[NumPorts], int sets[NumPorts],
                                    string what);
    port_log_t r;
    for (int p = 0; p < NumPorts; p++) begin
      r = find_log(ids[p], 0);
      if (r.tagid != ids[p]) fail($sformatf("%s: port %0d first access has no outcome", what, p));
      // The credit limits are registered from the partition registers and the
      // permits from the limits, so a request presented in the first cycle
      // waits two cycles in the arbiter.
      if (r.pick_cyc > reset_end + 3)
        fail($sformatf(
             "%s: port %0d first access picked at %0d, reset ended after %0d",
             what,
             p,
             r.pick_cyc,
             reset_end
             ));
      if (r.outcome != OutOwned)
        fail($sformatf(
             "%s: port %0d miss to set %0d way %0d got %s, exp OutOwned",
             what,
             p,
             sets[p],
             ways[p],
             r.outcome.name()
             ));
    end
  endtask

  // ===========================================================================
  // Main loop
  // ===========================================================================
  initial begin : cycle_loop
    forever begin
      @(negedge clk);
      if (rst_n) begin
        cycle++;
        cycle_begin();
        #1;
        cycle_end();
      end
      if (cycle > MaxCycles) fail("watchdog");
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic set_defaults();
    for (int n = 0; n < NumPartitions; n++) begin
      part_cfg[n] = '0;
      part_cfg[n].trk_pool_cap = 8'(NumTrackers);
    end
    part_cfg[0].way_mask = 8'hff;
    part_cfg[0].trk_reserve = 8'd4;
    part_cfg[1].way_mask = 8'h0f;
    part_cfg[1].trk_reserve = 8'd4;
    part_cfg[1].trk_pool_cap = 8'd12;
    part_cfg[2].way_mask = 8'h20;
    part_cfg[2].trk_reserve = 8'd2;
    part_cfg[2].trk_pool_cap = 8'd6;
    part_cfg[3].way_mask = 8'hf0;
    part_cfg[3].trk_reserve = 8'd2;
    part_cfg[3].trk_pool_cap = 8'd8;
    part_cfg[3].read_any = 1;
    part_cfg[3].write_cur = 1;
    csr_arb_port_part[0] = 0;
    csr_arb_port_part[1] = 1;
    csr_arb_port_part[2] = 2;
    csr_arb_port_part[3] = 0;
    for (int p = 0; p < NumPorts; p++) csr_arb_port_weight[p] = 8'd1;
  endtask

  task automatic test_dr01();
    line_addr_t line;
    int         first;
    int         second;
    int         write_id;
    port_log_t  a;
    port_log_t  c;
    int         start;
    line = make_line(9, 1, 0);
    make_resident(0, line, 1);
    if (find_way(line) < 0 || ref_state[0][1][find_way(line)] != MesiM) fail("DR-01 setup not M");

    // two atomics, two ports, one cycle apart
    push_req(0, OpAtomic, line, 0, cycle + 12, first);
    push_req(3, OpAtomic, line, 0, cycle + 13, second);
    wait_quiet("DR-01 atomics");
    a = find_log(first, 0);
    c = find_log(second, 0);
    if (a.outcome != OutDone || c.outcome != OutDone) fail("DR-01 atomics not both done");
    if (c.pick_cyc - a.pick_cyc < 9 && a.pick_cyc - c.pick_cyc < 9)
      fail($sformatf("DR-01 atomics picked %0d and %0d", a.pick_cyc, c.pick_cyc));

    // snoop behind a partial write hit waits for D5
    start = cycle;
    push_req(0, OpWrite, line, 0, start + 2, write_id);
    push_snoop(0, SnpInv, line, start + 4);
    wait_quiet("DR-01 snoop");
    $display("[%0d] DR-01 atomics picked %0d cycles apart", cycle, c.pick_cyc - a.pick_cyc);
    a = find_log(write_id, 0);
    if (a.outcome != OutDone) fail("DR-01 write not a hit");
    if (snoop_log[$].outcome != OutSnoopDone || snoop_log[$].prior_state != MesiM ||
        !snoop_log[$].fwd_data)
      fail("DR-01 snoop answer");
    if (snoop_log_pick[$] - a.pick_cyc < 9)
      fail($sformatf("DR-01 snoop picked %0d after write at %0d", snoop_log_pick[$], a.pick_cyc));
    $display("[%0d] DR-01 passed: snoop picked %0d cycles after the write", cycle,
             snoop_log_pick[$] - a.pick_cyc);
  endtask

  task automatic test_dr03();
    line_addr_t y;
    line_addr_t x;
    line_addr_t z;
    int         read_id;
    int         id0;
    int         id1;
    port_log_t  r;
    int         start;
    int         allocs;
    // one-way partition holds dirty Y
    y = make_line(3, 2, 1);
    x = make_line(4, 2, 1);
    make_resident(2, y, 1);
    if (find_way(y) != 5) fail("DR-03 setup way");
    start = cycle;
    push_req(2, OpRead, x, 0, start + 2, read_id);
    push_snoop(1, SnpInv, y, start + 4);
    wait_quiet("DR-03 victim");
    r = find_log(read_id, 0);
    if (r.outcome != OutOwned) fail("DR-03 read did not allocate");
    if (snoop_log_pick[$] != r.pick_cyc + 1)
      fail($sformatf("DR-03 snoop picked at %0d, read at %0d", snoop_log_pick[$], r.pick_cyc));
    if (snoop_log[$].prior_state != MesiM || snoop_log[$].final_state != MesiI ||
        !snoop_log[$].fwd_data)
      fail("DR-03 snoop lost the dirty victim");

    // two reads of one line a cycle apart
    z = make_line(5, 3, 2);
    start = cycle;
    push_req(0, OpRead, z, 0, start + 2, id0);
    push_req(3, OpRead, z, 0, start + 3, id1);
    wait_quiet("DR-03 reads");
    allocs = count_alloc_by_addr.exists(z) ? count_alloc_by_addr[z] : 0;
    if (allocs != 1) fail($sformatf("DR-03 %0d trackers for one line", allocs));
    // The second read sees the first one's tracker and merges into it
    if (find_log(id1, 0).outcome != OutOwned || find_log(id1, 0).trk != find_log(id0, 0).trk)
      fail("DR-03 second read did not merge into the first read's tracker");
    $display("[%0d] DR-03 passed", cycle);
  endtask

  task automatic test_dr05();
    line_addr_t lines[$];
    int         ids  [$];
    int         id;
    int         p;
    port_log_t  r;
    csr_arb_port_part[2] = 0;
    for (int s = 0; s < 8; s++) begin
      for (int t = 0; t < 4; t++) lines.push_back(make_line(16 + t, s, 3));
    end
    foreach (lines[i]) begin
      p = i % NumPorts;
      if (p == 1 && line_set(lines[i]) >= 4) p = 0;
      if (p != 1 && line_set(lines[i]) < 4) p = 1;
      push_req(p, OpRead, lines[i], 0, 0, id);
    end
    wait_quiet("DR-05 fills");
    foreach (lines[i]) begin
      p = (line_set(lines[i]) < 4) ? 1 : ((i % 2 != 0) ? 3 : 0);
      push_req(p, OpRead, lines[i], 0, 0, id);
      ids.push_back(id);
    end
    wait_quiet("DR-05 reads");
    foreach (ids[i]) begin
      r = find_log(ids[i], 0);
      if (r.outcome != OutDone || !r.hit) fail($sformatf("DR-05 line %h lost", lines[i]));
    end
    csr_arb_port_part[2] = 2;
    $display("[%0d] DR-05 passed: %0d lines", cycle, lines.size());
  endtask

  task automatic test_rmw_victim();
    line_addr_t a;
    line_addr_t bline;
    int         write_id;
    int         read_id;
    port_log_t  r;
    csr_arb_port_part[3] = 2;
    a = make_line(6, 5, 2);
    bline = make_line(7, 5, 2);
    make_resident(2, a, 1);
    if (find_way(a) != 5) fail("RMW case setup way");
    push_req(2, OpWrite, a, 0, cycle + 2, write_id);
    push_req(3, OpRead, bline, 0, cycle + 3, read_id);
    wait_quiet("RMW victim");
    if (find_log(write_id, 0).outcome != OutDone) fail("RMW case write not a hit");
    r = find_log(read_id, 0);
    if (r.outcome != OutParkSet) fail($sformatf("RMW case read got %s", r.outcome.name()));
    r = find_log(read_id, 1);
    if (r.outcome != OutOwned) fail("RMW case retry did not allocate");
    csr_arb_port_part[3] = 0;
    $display("[%0d] RMW victim case passed", cycle);
  endtask

  // Partition 0 takes way 5, owned by partition 2, as a dirty victim. The
  // eviction entry is charged to partition 2, so only its headroom counts.
  task automatic test_victim_owner();
    line_addr_t owned;
    line_addr_t miss;
    int         id;
    port_log_t  r;
    set_defaults();
    owned = make_line(12, 9, 1);
    miss = make_line(13, 9, 1);
    make_resident(2, owned, 1);
    if (find_way(owned) != 5 || ref_state[1][9][5] != MesiM) fail("victim owner setup");
    part_cfg[0].way_mask = 8'h20;
    evict_part_ok = MaxPartitions'(1);
    push_req(0, OpRead, miss, 0, 0, id);
    repeat (40) @(posedge clk);
    r = find_log(id, 0);
    if (r.outcome != OutParkEvict)
      fail($sformatf("victim owner: refused owner got %s", r.outcome.name()));
    evict_part_ok = MaxPartitions'(4);
    wait_quiet("victim owner");
    if (find_way(miss) != 5 || find_way(owned) >= 0) fail("victim owner: no allocation");
    evict_part_ok = '1;
    set_defaults();
    $display("[%0d] victim owner eviction headroom passed", cycle);
  endtask

  task automatic test_way_group();
    line_addr_t g;
    int         id;
    port_log_t  r;
    csr_arb_port_part[0] = 3;
    g = make_line(8, 6, 3);
    make_resident(0, g, 0);
    csr_arb_port_part[0] = 0;
    if (find_way(g) < 4) fail("way-group setup way");
    push_req(1, OpRead, g, 0, 0, id);
    wait_quiet("way group");
    r = find_log(id, 0);
    if (r.outcome != OutRetry || !r.retry_both) fail("way-group retry missing");
    r = find_log(id, 1);
    if (r.outcome != OutDone) fail("way-group second try not done");
    $display("[%0d] way-group retry passed", cycle);
  endtask

  task automatic test_credits();
    int id;
    // one credit for partition 0, two requesting ports in different banks
    part_cfg[0].trk_reserve = 8'd0;
    part_cfg[0].trk_pool_cap = 8'd1;
    go_latency_min = 30;
    go_latency_max = 60;
    for (int n = 0; n < NumPartitions; n++) begin
      held_max[n] = 0;
      trk_full_count[n] = 0;
    end
    pool_used_max = 0;
    repeat (4) @(posedge clk);
    for (int i = 0; i < 6; i++) begin
      push_req(0, OpRead, make_line(40 + i, 8, 0), 0, 0, id);
      push_req(3, OpRead, make_line(40 + i, 8, 1), 0, 0, id);
    end
    wait_quiet("credit cap");
    if (held_max[0] != 1 || trk_full_count[0] == 0)
      fail($sformatf("credit cap: max held %0d full cycles %0d", held_max[0], trk_full_count[0]));

    // shared pool of two between partitions 1 and 3
    set_defaults();
    part_cfg[0].trk_reserve = 8'd15;
    part_cfg[2].trk_reserve = 8'd15;
    part_cfg[1].trk_reserve = 8'd0;
    part_cfg[3].trk_reserve = 8'd0;
    csr_arb_port_part[2] = 3;
    csr_arb_port_part[3] = 3;
    pool_used_max = 0;
    trk_full_count[1] = 0;
    trk_full_count[3] = 0;
    repeat (4) @(posedge clk);
    for (int i = 0; i < 6; i++) begin
      push_req(1, OpRead, make_line(50 + i, 9, 0), 0, 0, id);
      push_req(2, OpRead, make_line(50 + i, 9, 1), 0, 0, id);
      push_req(3, OpRead, make_line(50 + i, 9, 2), 0, 0, id);
    end
    wait_quiet("credit pool");
    if (pool_used_max != 2 || trk_full_count[1] + trk_full_count[3] == 0)
      fail($sformatf("credit pool: max used %0d", pool_used_max));
    set_defaults();
    go_latency_min = 4;
    go_latency_max = 30;
    $display("[%0d] credit limits passed", cycle);
  endtask

  // Partition 1 holds the whole shared pool of two while partition 3, with no
  // reserve, waits for it. The two sit in different halves of the pool-use
  // sum, and every cycle of the wait must count as a tracker-full cycle of
  // partition 3. The registered counts may start the count a few cycles late.
  task automatic test_pool_full();
    localparam int Slack = 4;
    int id;
    int start;
    int starved;
    set_defaults();
    part_cfg[0].trk_reserve = 8'd15;
    part_cfg[2].trk_reserve = 8'd15;
    part_cfg[1].trk_reserve = 8'd0;
    part_cfg[3].trk_reserve = 8'd0;
    csr_arb_port_part[0] = 1;
    csr_arb_port_part[1] = 1;
    csr_arb_port_part[2] = 3;
    csr_arb_port_part[3] = 3;
    go_latency_min = 60;
    go_latency_max = 80;
    repeat (4) @(posedge clk);

    // pool taken by partition 1
    push_req(0, OpRead, make_line(60, 11, 0), 0, 0, id);
    push_req(1, OpRead, make_line(61, 11, 1), 0, 0, id);
    start = cycle;
    while (held[1] != 2) begin
      @(posedge clk);
      if (cycle - start > 200) fail("pool full: partition 1 did not take the pool");
    end
    repeat (Slack) @(posedge clk);

    // partition 3 waits
    trk_full_count[3] = 0;
    starved = 0;
    push_req(2, OpRead, make_line(62, 11, 2), 0, 0, id);
    while (held[1] == 2) begin
      @(posedge clk);
      if (held[3] == 0) starved++;
    end
    wait_quiet("pool full");
    if (starved < 20 || trk_full_count[3] < starved - Slack)
      fail($sformatf(
           "pool full: %0d tracker-full cycles in %0d cycles without credit",
           trk_full_count[3],
           starved
           ));
    set_defaults();
    go_latency_min = 4;
    go_latency_max = 30;
    $display("[%0d] pool full passed: %0d of %0d cycles counted", cycle, trk_full_count[3],
             starved);
  endtask

  // Four ports of one partition share one credit with weights 4:2:1:1. Each
  // port hits in its own bank, so the credit is the only contended resource
  // and the takes must follow the weights, within one round.
  task automatic test_credit_order();
    localparam int Rounds = 12;
    int         weights   [NumPorts] = '{4, 2, 1, 1};
    int         weight_sum;
    int         takes     [NumPorts];
    int         total;
    int         id;
    line_addr_t lines     [NumPorts];
    set_defaults();
    for (int p = 0; p < NumPorts; p++) begin
      lines[p] = make_line(30 + p, 12, p);
      make_resident(p, lines[p], 0);
    end
    part_cfg[0].trk_reserve  = 8'd0;
    part_cfg[0].trk_pool_cap = 8'd1;
    weight_sum = 0;
    for (int p = 0; p < NumPorts; p++) begin
      csr_arb_port_part[p]   = 0;
      csr_arb_port_weight[p] = 8'(weights[p]);
      weight_sum += weights[p];
    end
    repeat (4) @(posedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < 2 * Rounds * weights[p] + 8; i++) push_req(p, OpRead, lines[p], 0, 0, id);
      credit_take_count[p] = 0;
    end
    total = 0;
    while (total < Rounds * weight_sum) begin
      @(posedge clk);
      total = 0;
      for (int p = 0; p < NumPorts; p++) total += credit_take_count[p];
    end
    for (int p = 0; p < NumPorts; p++) takes[p] = credit_take_count[p];
    wait_quiet("credit order");
    for (int p = 0; p < NumPorts; p++) begin
      int share;
      share = total * weights[p] / weight_sum;
      $display("[%0d] credit order: port %0d weight %0d takes %0d share %0d", cycle, p, weights[p],
               takes[p], share);
      if (takes[p] > share + weights[p] || takes[p] < share - weights[p])
        fail($sformatf(
             "credit order: port %0d took %0d of %0d, share %0d", p, takes[p], total, share));
    end
    set_defaults();
    $display("[%0d] credit order passed", cycle);
  endtask

  // A flush walk in bank 0 beside a port that hits in bank 0. The port always
  // has deficit left when it presents, so a flush must never be picked over it.
  task automatic test_flush_rank();
    line_addr_t line;
    pipe_op_t   flush;
    int         id;
    int         flush_done;
    set_defaults();
    line = make_line(34, 20, 0);
    make_resident(0, line, 0);
    flush_over_port = 0;
    flush_done = count_flush;
    for (int i = 0; i < 48; i++) begin
      flush = '0;
      flush.valid = 1;
      flush.src = SrcFlush;
      flush.kind = OpFlushWay;
      flush.addr = make_line(0, i % SetsPerBank, 0);
      flush.part = part_idx_t'(3);
      flush.flush_set = set_idx_t'(i % SetsPerBank);
      flush.flush_way = way_idx_t'(i % NumWays);
      flush_queue.push_back(flush);
      push_req(0, OpRead, line, 0, 0, id);
    end
    wait_quiet("flush rank");
    if (flush_over_port != 0)
      fail($sformatf("flush rank: %0d flush picks over a presenting port", flush_over_port));
    if (count_flush - flush_done < 48) fail("flush rank: flush walk did not finish");
    $display("[%0d] flush rank passed", cycle);
  endtask

  function automatic bit snoop_at(pipe_op_t op, line_addr_t line);
    return op.valid && op.src == SrcSnoop && op.addr == line;
  endfunction

  // Upgrade of an S line ended by GO-I or GO-Err, with a snoop at T2 in the
  // GO's own cycle or one cycle after it, before the fill
  task automatic test_upgrade_go_lost(go_state_e go, bit same_cycle, int tag);
    line_addr_t line;
    int         b;
    int         set;
    int         way;
    int         t;
    int         write_id;
    int         read_id;
    int         start;
    string      name;
    if (same_cycle) name = $sformatf("upgrade %s, snoop with GO", go.name());
    else name = $sformatf("upgrade %s, snoop after GO", go.name());
    line = make_line(tag, 6, 2);
    b = line_bank(line);
    set = line_set(line);
    make_resident(0, line, 0);
    way = find_way(line);
    if (way < 0 || ref_state[b][set][way] != MesiS) fail($sformatf("%s: setup not S", name));

    // upgrade tracker held before its GO
    go_force_valid = 1;
    go_force_addr  = line;
    go_force_state = go;
    go_latency_min = 200;
    go_latency_max = 200;
    push_req(0, OpWrite, line, 0, cycle + 2, write_id);
    start = cycle;
    t = -1;
    while (t < 0) begin
      @(posedge clk);
      t = trk_cam(line);
      if (cycle - start > 100) fail($sformatf("%s: no upgrade tracker", name));
    end
    if (trk_m[t].kind != TrkRdOwn || trk_m[t].go_seen) fail($sformatf("%s: tracker", name));
    trk_m[t].go_time = cycle + 1000;

    // GO timed against the snoop
    push_snoop(b, SnpCur, line, 0);
    start = cycle;
    while (!snoop_at(
        same_cycle ? pipe_t1[b] : pipe_i[b], line
    )) begin
      @(posedge clk);
      if (cycle - start > 100) fail($sformatf("%s: snoop not picked", name));
    end
    trk_m[t].go_time = cycle + 1;
    while (!snoop_at(
        pipe_t2[b], line
    )) begin
      @(posedge clk);
      if (cycle - start > 100) fail($sformatf("%s: snoop not at T2", name));
    end
    if (!trk_m[t].go_seen || !ref_pend[b][set][way])
      fail($sformatf("%s: snoop not between GO and fill", name));
    go_force_valid = 0;
    go_latency_min = 4;
    go_latency_max = 30;
    wait_quiet(name);

    if (snoop_log[$].outcome != OutSnoopDone || snoop_log[$].prior_state != MesiI ||
        snoop_log[$].final_state != MesiI || snoop_log[$].fwd_data)
      fail($sformatf(
           "%s: snoop answer %s %s",
           name,
           snoop_log[$].prior_state.name(),
           snoop_log[$].final_state.name()
           ));
    if (first_decision(write_id).outcome != OutOwned) fail($sformatf("%s: write outcome", name));

    // the S copy is gone, so a read misses
    push_req(0, OpRead, line, 0, 0, read_id);
    wait_quiet(name);
    if (first_decision(read_id).outcome != OutOwned || first_decision(read_id).hit)
      fail($sformatf("%s: read after the GO hit the old S copy", name));
    $display("[%0d] %s passed", cycle, name);
  endtask

  task automatic test_random();
    int start;
    csr_arb_port_part[3] = 3;
    port_random = 1;
    snoop_random = 1;
    flush_random = 1;
    inject_errors = 1;
    offer_withhold_pct = 5;
    evict_part_random = 1;
    start = cycle;
    while (cycle - start < RandomCycles) begin
      @(posedge clk);
      // a flush by address holds one line, and every port accesses it
      if (cycle - start == RandomCycles / 4) begin
        int id;
        hold_addr_next = make_line(int'($urandom_range(3)), int'($urandom_range(3)),
                                   int'($urandom_range(3)));
        hold_next = 1;
        for (int p = 0; p < NumPorts; p++) begin
          push_req(p, (p % 2 == 0) ? OpWrite : OpRead, hold_addr_next, 0, cycle + 1, id);
        end
      end
      if (cycle - start == RandomCycles / 4 + 1000) hold_next = 0;
      if (cycle - start == RandomCycles / 2) part_cfg[3].no_alloc = 1;
      if (cycle - start == (3 * RandomCycles) / 4) begin
        // atomics of partition 3 waited for the end of no-allocate mode
        part_cfg[3].no_alloc = 0;
        for (int p = 0; p < NumPorts; p++) port_last_done[p] = cycle;
      end
    end
    port_random  = 0;
    snoop_random = 0;
    flush_random = 0;
    evict_part_random = 0;
    wait_quiet("random");
    for (int n = 0; n < NumPartitions; n++) begin
      if (held[n] != 0) fail($sformatf("partition %0d still holds %0d credits", n, held[n]));
    end
    $display(
        "[%0d] random mix passed: ops %0d hits %0d allocs %0d evicts %0d snoops %0d flush %0d parkset %0d groupretry %0d",
        cycle, count_ops, count_hits, count_allocs, count_evicts, count_snoops, count_flush,
        count_park_set, count_retry_groups);
    for (int p = 0; p < NumPorts; p++)
      $display("  port %0d completions %0d", p, port_done_count[p]);
    $display("  merges %0d, writes re-issued after GO-I %0d", count_merges, count_reissues);
    $display("  merged reads sent back %0d, settles %0d", count_merge_backs, count_settles);
    $display("  misses evicting another partition's line %0d", count_evicts_other);
    $display("  accesses held on a flushed line %0d", count_held);
    $display("  reads served from the line kept for them %0d", count_reserved);
    if (count_reissues == 0) fail("no write re-issued in the random mix");
    if (count_held == 0) fail("no access held on a flushed line in the random mix");
    if (count_reserved == 0) fail("no read served from the line kept for it in the random mix");
    if (count_evicts_other == 0) fail("no miss evicted another partition's line in the random mix");
  endtask

  // Ports 0 and 3 share partition 0, so their misses to one line merge
  task automatic test_merge_random();
    int start;
    int merges_before;
    set_defaults();

    // one partition and a slower host, so requests of several ports meet a live tracker
    for (int p = 0; p < NumPorts; p++) csr_arb_port_part[p] = 0;
    go_latency_min = 30;
    go_latency_max = 60;
    merges_before = count_merges;
    random_tags = 12;
    port_random = 1;
    inject_errors = 1;
    start = cycle;

    // run on past the half length until a merged read has gone back and a tracker settled
    while ((cycle - start < RandomCycles / 2) ||
           ((count_merge_backs == 0 || count_settles == 0) && (cycle - start < 2 * RandomCycles)))
      @(posedge clk);
    port_random = 0;
    wait_quiet("merge random");
    $display("[%0d] merge mix passed: %0d merges", cycle, count_merges - merges_before);
    if (count_merges - merges_before == 0) fail("no merge in the merge mix");
    if (count_merge_backs == 0 || count_settles == 0) fail("no merged read sent back or settled");
    inject_errors = 0;
    random_tags = 4;
    set_defaults();
    go_latency_min = 4;
    go_latency_max = 30;
  endtask

  task automatic test_reset_first_access();
    int         ways      [NumPorts];
    int         sets      [NumPorts];
    int         banks     [NumPorts];
    int         ids       [NumPorts];
    line_addr_t resident  [NumPorts];
    int         id;
    int         start;
    bit         in_flight;
    pipe_op_t   flush;
    inject_errors = 0;
    offer_withhold_pct = 0;
    for (int r = 0; r < NumWays; r++) begin
      for (int p = 0; p < NumPorts; p++) begin
        ways[p]  = (r + 2 * p) % NumWays;
        sets[p]  = (5 * r + 3 * p) % SetsPerBank;
        banks[p] = (p + r) % NumBanks;
      end
      single_way_parts(ways);

      // dirty line in each port's single way
      for (int p = 0; p < NumPorts; p++) begin
        resident[p] = make_line(60 + r, sets[p], banks[p]);
        push_req(p, OpWrite, resident[p], 1, 0, id);
      end
      wait_quiet("reset case setup");
      for (int p = 0; p < NumPorts; p++) begin
        if (find_way(resident[p]) != ways[p] || ref_state[banks[p]][sets[p]][ways[p]] != MesiM)
          fail($sformatf("reset case round %0d setup port %0d", r, p));
      end

      // a flush tracker and snoops, then partial write hits, all in flight at reset
      go_latency_min = 40;
      go_latency_max = 60;
      flush = '0;
      flush.valid = 1;
      flush.src = SrcFlush;
      flush.kind = OpClFlush;
      flush.addr = make_line(90 + r, (sets[0] + 2) % SetsPerBank, banks[0]);
      flush_queue.push_back(flush);
      start = cycle;
      for (int p = 0; p < NumPorts; p++) begin
        push_snoop(banks[p], SnpData, make_line(70 + r, (sets[p] + 1) % SetsPerBank, banks[p]),
                   start + 1);
        push_req(p, OpWrite, resident[p], 0, start + 4, id);
      end
      in_flight = 0;
      while (!in_flight) begin
        @(posedge clk);
        in_flight = 1;
        for (int p = 0; p < NumPorts; p++) begin
          if (!(pipe_t2[banks[p]].valid && pipe_t2[banks[p]].src == SrcPort &&
                pipe_t2[banks[p]].addr == resident[p] && !pipe_t1[banks[p]].valid &&
                !pipe_i[banks[p]].valid))
            in_flight = 0;
        end
        if (cycle - start > 100) fail($sformatf("reset case round %0d writes not at T2", r));
      end

      in_flight = 0;
      for (int t = 0; t < NumTrackers; t++) begin
        if (trk_m[t].live && trk_m[t].kind == TrkClFlush) in_flight = 1;
      end
      if (!in_flight) fail($sformatf("reset case round %0d flush tracker not live", r));
      begin_reset();
      go_latency_min = 4;
      go_latency_max = 30;
      push_first_misses(80 + r, sets, banks, ids);
      end_reset();
      wait_quiet("reset case misses");
      check_first_misses(ids, ways, sets, $sformatf("mid-traffic reset round %0d", r));
    end
    set_defaults();
    $display("[%0d] first access after mid-traffic reset passed: %0d rounds", cycle, NumWays);
  endtask

  initial begin : main
    cycle = 0;
    debug = $test$plusargs("debug");
    set_defaults();
    reset_bench();
    flush_busy = 0;
    evict_blocked = 0;
    evict_part_ok = '1;
    evict_part_random = 0;
    inject_errors = 0;
    go_force_valid = 0;
    csr_arb_flush_op = '0;
    hold_next = 0;
    hold_addr_next = '0;
    count_held = 0;
    count_reserved = 0;
    for (int b = 0; b < NumBanks; b++) begin
      held_t1[b] = 0;
      held_t2[b] = 0;
    end
    go_latency_min = 4;
    go_latency_max = 30;
    offer_withhold_pct = 0;
    repeat (5) @(posedge clk);

    // first access after power-on reset
    begin
      int ways [NumPorts];
      int sets [NumPorts];
      int banks[NumPorts];
      int ids  [NumPorts];
      ways  = '{0, 3, 5, 7};
      sets  = '{0, 5, 10, 15};
      banks = '{0, 1, 2, 3};
      single_way_parts(ways);
      push_first_misses(100, sets, banks, ids);
      #2 rst_n = 1;
      reset_end = cycle;
      wait_quiet("power-on misses");
      check_first_misses(ids, ways, sets, "power-on reset");
      set_defaults();
      $display("[%0d] first access after power-on reset passed", cycle);
    end

    test_dr01();
    test_dr03();
    test_dr05();
    test_rmw_victim();
    test_victim_owner();
    test_way_group();
    test_credits();
    test_pool_full();
    test_credit_order();
    test_flush_rank();
    test_random();
    test_merge_random();
    test_upgrade_go_lost(GoI, 1, 44);
    test_upgrade_go_lost(GoI, 0, 45);
    test_upgrade_go_lost(GoErr, 1, 46);
    test_upgrade_go_lost(GoErr, 0, 47);
    test_reset_first_access();
    $display("TEST PASSED pipe");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
