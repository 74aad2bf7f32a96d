// -----------------------------------------------------------------------------
// tb_mshr.sv : tracker, host receive and request unit testbench
// -----------------------------------------------------------------------------
// The reference model updates its state with blocking assignments inside the
// clocked bench process, and its helpers take whole indices and buses
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module tb_mshr;

  import dh_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================
  parameter int unsigned NumTrackers = DefaultTrackers;
  parameter int unsigned NumPorts = DefaultPorts;
  parameter int unsigned NumPartitions = DefaultPartitions;
  parameter int unsigned CapacityKib = DefaultCapacityKib;

  localparam int unsigned SetWidth = $clog2(sets_per_bank(CapacityKib));
  localparam int unsigned HostLoop = 144;
  // The loop of 154 cycles runs from a credit take at I to the next take at I.
  // Allocation is two cycles after I and a credit returned in cycle c is taken
  // at I in c+2, so allocation to credit return has 150 cycles.
  localparam int unsigned LoopBudget = HostLoop + 6;
  localparam int unsigned SlotsPerPort = 32;
  localparam int unsigned LinesPerBank = 12;
  localparam longint WatchdogLimit = 400000;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  longint cyc;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WatchdogLimit) begin
      $fatal(1, "tb_mshr: watchdog expired at cycle %0d", cyc);
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  pipe_op_t       arb_tag_op_i           [       NumBanks];
  trk_lookup_t    mshr_tag_lookup_t2     [       NumBanks];
  trk_offer2_t    mshr_tag_offer         [       NumBanks];
  trk_alloc_t     tag_mshr_alloc_t2      [       NumBanks];
  trk_alloc_t     tag_mshr_alloc_t3      [       NumBanks];
  outcome_t       tag_outcome_t3         [       NumBanks];
  trk_go_t        h2drx_mshr_go;
  trk_data_t      h2drx_mshr_data;
  line_data_t     h2drx_mshr_data_line;
  trk_status_t    mshr_h2drx_status      [    NumTrackers];
  logic           mshr_d2h_req_valid     [       NumBanks];
  d2h_req_t       mshr_d2h_req           [       NumBanks];
  logic           d2h_mshr_req_ready     [       NumBanks];
  logic           mshr_arb_fill_req      [       NumBanks];
  logic           mshr_arb_fill_group    [       NumBanks];
  logic           arb_mshr_fill_grant    [       NumBanks];
  fill_write_t    mshr_data_fill_f2      [       NumBanks];
  line_data_t     mshr_data_fill_line_f2 [       NumBanks];
  fill_state_t    mshr_tag_fill_f2       [       NumBanks];
  trk_wake_t      mshr_port_wake;
  port_cpl_t      mshr_port_cpl;
  line_data_t     mshr_port_cpl_line;
  port_credit_t   port_mshr_cpl_credit   [       NumPorts];
  trk_release_t   mshr_rel_trk           [       NumBanks];
  credit_return_t mshr_arb_credit        [     NumBanks+1];
  pull_done_t     evict_mshr_pull_done;
  pull_done_t     mshr_evict_pull_cancel;
  logic           mshr_csr_trk_live      [    NumTrackers];
  logic           mshr_csr_flush_done;
  trk_merge_t     tag_mshr_merge_t2      [       NumBanks];
  trk_merge_t     tag_mshr_merge_t3      [       NumBanks];
  trk_member_t    mshr_tag_member_t2     [       NumBanks];
  merge_wake_t    mshr_port_merge_wake;
  merge_back_t    port_mshr_back         [       NumPorts];

  logic           h2d_rsp_valid;
  h2d_rsp_t       h2d_rsp;
  logic           h2d_rsp_credit_return;
  logic           h2d_data_valid;
  h2d_data_t      h2d_data;
  logic           h2d_data_credit_return;
  evict_status_t  evict_h2drx_status     [NumEvictEntries];
  evict_rsp_t     h2drx_evict_rsp;
  proto_err_t     h2drx_csr_proto;

  logic           evict_d2h_req_valid;
  d2h_req_t       evict_d2h_req;
  logic           d2h_evict_req_ready;
  logic           d2h_req_valid;
  d2h_req_t       d2h_req;
  logic           d2h_req_credit_return;

  dh_mshr #(
      .NumTrackers  (NumTrackers),
      .NumPorts     (NumPorts),
      .NumPartitions(NumPartitions),
      .CapacityKib  (CapacityKib)
  ) u_mshr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .arb_tag_op_i          (arb_tag_op_i),
      .mshr_tag_lookup_t2    (mshr_tag_lookup_t2),
      .mshr_tag_offer        (mshr_tag_offer),
      .tag_mshr_alloc_t3     (tag_mshr_alloc_t3),
      .tag_outcome_t3        (tag_outcome_t3),
      .h2drx_mshr_go         (h2drx_mshr_go),
      .h2drx_mshr_data       (h2drx_mshr_data),
      .h2drx_mshr_data_line  (h2drx_mshr_data_line),
      .h2drx_evict_rsp       (h2drx_evict_rsp),
      .mshr_h2drx_status     (mshr_h2drx_status),
      .tag_mshr_merge_t3     (tag_mshr_merge_t3),
      .mshr_tag_member_t2    (mshr_tag_member_t2),
      .mshr_port_merge_wake  (mshr_port_merge_wake),
      .port_mshr_back        (port_mshr_back),
      .mshr_d2h_req_valid    (mshr_d2h_req_valid),
      .mshr_d2h_req          (mshr_d2h_req),
      .d2h_mshr_req_ready    (d2h_mshr_req_ready),
      .mshr_arb_fill_req     (mshr_arb_fill_req),
      .mshr_arb_fill_group   (mshr_arb_fill_group),
      .arb_mshr_fill_grant   (arb_mshr_fill_grant),
      .mshr_data_fill_f2     (mshr_data_fill_f2),
      .mshr_data_fill_line_f2(mshr_data_fill_line_f2),
      .mshr_tag_fill_f2      (mshr_tag_fill_f2),
      .mshr_port_wake        (mshr_port_wake),
      .mshr_port_cpl         (mshr_port_cpl),
      .mshr_port_cpl_line    (mshr_port_cpl_line),
      .port_mshr_cpl_credit  (port_mshr_cpl_credit),
      .mshr_rel_trk          (mshr_rel_trk),
      .mshr_arb_credit       (mshr_arb_credit),
      .evict_mshr_pull_done  (evict_mshr_pull_done),
      .mshr_evict_pull_cancel(mshr_evict_pull_cancel),
      .mshr_csr_trk_live     (mshr_csr_trk_live),
      .mshr_csr_flush_done   (mshr_csr_flush_done)
  );

  dh_h2drx #(
      .NumTrackers(NumTrackers)
  ) u_h2drx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .h2d_rsp_valid         (h2d_rsp_valid),
      .h2d_rsp               (h2d_rsp),
      .h2d_rsp_credit_return (h2d_rsp_credit_return),
      .h2d_data_valid        (h2d_data_valid),
      .h2d_data              (h2d_data),
      .h2d_data_credit_return(h2d_data_credit_return),
      .mshr_h2drx_status     (mshr_h2drx_status),
      .evict_h2drx_status    (evict_h2drx_status),
      .h2drx_mshr_go         (h2drx_mshr_go),
      .h2drx_mshr_data       (h2drx_mshr_data),
      .h2drx_mshr_data_line  (h2drx_mshr_data_line),
      .h2drx_evict_rsp       (h2drx_evict_rsp),
      .h2drx_csr_proto       (h2drx_csr_proto)
  );

  dh_d2hreq u_d2hreq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .mshr_d2h_req_valid   (mshr_d2h_req_valid),
      .mshr_d2h_req         (mshr_d2h_req),
      .d2h_mshr_req_ready   (d2h_mshr_req_ready),
      .evict_d2h_req_valid  (evict_d2h_req_valid),
      .evict_d2h_req        (evict_d2h_req),
      .d2h_evict_req_ready  (d2h_evict_req_ready),
      .d2h_req_valid        (d2h_req_valid),
      .d2h_req              (d2h_req),
      .d2h_req_credit_return(d2h_req_credit_return)
  );

  // No eviction entry is live in this bench, so every eviction cqid is idle
  always_comb begin
    for (int e = 0; e < NumEvictEntries; e++) begin
      evict_h2drx_status[e] = '0;
    end
  end

  // ===========================================================================
  // Bench knobs
  // ===========================================================================
  typedef enum int {
    ModeIdle,
    ModeRandom,
    ModeLoop,
    ModeStream,
    ModeSkew,
    ModeBurst
  } mode_e;

  mode_e  mode;
  bit     generate_new;
  int     grant_percent;
  int     ready_percent;
  // return slot credits of each port as the tracker side holds them, and the
  // credit a completion took this cycle
  int     credit_count   [NumPorts];
  bit     credit_reserve [NumPorts];
  int     credit_slot    [NumPorts];
  bit     credit_general_used[NumPorts];
  bit     credit_reserve_used[NumPorts];
  int     new_percent;
  longint errors_injected;

  // Path counters; every path must be seen by the end of the run
  typedef enum int {
    CovRetryWake,
    CovReserveCredit,
    CovReplayParked,
    CovPullCancel,
    CovParkTrk,
    CovParkRecent,
    CovNoDataFill,
    CovFailedInvalidate,
    CovFlushDone,
    CovGoFirst,
    CovDataFirst,
    CovSameCycle,
    CovNonCacheable,
    CovRdCurr,
    CovReleaseQueued,
    CovReissue,
    CovMerge,
    CovMergeHeldRead,
    CovMergeReplay,
    CovMergeBack,
    CovMergeRetry,
    CovSnoopWait,
    CovSnoopAhead,
    CovSnoopSendBack,
    CovSnoopReadFree,
    CovSettleClear,
    CovUrgentFill,
    CovUrgentSkip,
    CovNoDataGoS,
    CovOwnGoS,
    CovReserveSettle,
    CovReserveOwn,
    CovSnoopWakeRetry,
    CovReserveClear,
    CovFillAnswer,
    CovFillWake,
    NumCov
  } cov_e;

  longint cov[NumCov];
  longint fill_cpl_cyc;
  longint errors_seen;
  longint checks;

  // ===========================================================================
  // Requests, one per port slot
  // ===========================================================================
  typedef enum int {
    ReqFree,
    ReqWaitIssue,
    ReqInPipe,
    ReqParked,
    ReqOwned,
    ReqReplayWait,
    ReqMerged,
    ReqDone
  } req_state_e;

  typedef struct {
    req_state_e state;
    int         bank;
    int         line;
    line_addr_t addr;
    int         port;
    int         slot;
    part_idx_t  part;
    trk_kind_e  tkind;
    op_kind_e   pkind;
    bit         hit_op;
    bit         replay;
    trk_idx_t   trk;
    longint     ready_at;
    longint     park_cyc;
  } req_t;

  localparam int unsigned NumReqs = NumPorts * SlotsPerPort;

  req_t       reqs         [ NumReqs];
  line_addr_t line_addr    [NumBanks] [LinesPerBank];
  int         i_req        [NumBanks];
  int         t1_req       [NumBanks];
  int         t2_req       [NumBanks];
  bit         i_snoop      [NumBanks];
  bit         t1_snoop     [NumBanks];
  bit         t2_snoop     [NumBanks];
  line_addr_t i_snoop_addr [NumBanks];
  line_addr_t t1_snoop_addr[NumBanks];
  line_addr_t t2_snoop_addr[NumBanks];
  longint     reqs_done;
  longint     reqs_started;

  // ===========================================================================
  // Tracker reference model
  // ===========================================================================
  typedef struct {
    bit         live;
    bit         addr_live;
    int         req;
    trk_kind_e  kind;
    line_addr_t addr;
    int         bank;
    way_idx_t   way;
    bit         cacheable;
    op_kind_e   pkind;
    part_idx_t  part;
    longint     alloc_cyc;
    bit         sent;
    longint     send_cyc;
    go_state_e  go_plan;
    bit         expects_go;
    bit         expects_data;
    bit         go_seen;
    go_state_e  go;
    bit         data_seen;
    line_data_t line;
    bit         pull_done;
    bit         complete;
    longint     complete_cyc;
    bit         fill_route;
    bit         f2_done;
    bit         replay_wait;
    bit         credit_early;
    bit   [7:0] merged;
    int         merged_req   [8];
    bit         woken;
    bit         served;
    bit         snoop;
    longint     snoop_cyc;
    bit         settling;
    bit         primary_woken;
    bit         primary_back;
    bit         reserve;
    longint     settle_cyc;
    bit         clear_owed;
  } trk_model_t;

  trk_model_t tm[NumTrackers];

  function automatic trk_model_t blank_trk();
    trk_model_t m;
    m.live         = 1'b0;
    m.addr_live    = 1'b0;
    m.req          = -1;
    m.kind         = TrkRdShared;
    m.addr         = '0;
    m.bank         = 0;
    m.way          = '0;
    m.cacheable    = 1'b0;
    m.pkind        = OpRead;
    m.part         = '0;
    m.alloc_cyc    = 0;
    m.sent         = 1'b0;
    m.send_cyc     = 0;
    m.go_plan      = GoI;
    m.expects_go   = 1'b0;
    m.expects_data = 1'b0;
    m.go_seen      = 1'b0;
    m.go           = GoI;
    m.data_seen    = 1'b0;
    m.line         = '0;
    m.pull_done    = 1'b0;
    m.complete     = 1'b0;
    m.complete_cyc = 0;
    m.fill_route   = 1'b0;
    m.f2_done      = 1'b0;
    m.replay_wait  = 1'b0;
    m.credit_early = 1'b0;
    m.merged       = '0;
    for (int p = 0; p < 8; p++) m.merged_req[p] = -1;
    m.woken        = 1'b0;
    m.served       = 1'b0;
    m.snoop        = 1'b0;
    m.snoop_cyc    = 0;
    m.settling     = 1'b0;
    m.primary_woken = 1'b0;
    m.primary_back  = 1'b0;
    m.reserve      = 1'b0;
    m.settle_cyc   = 0;
    m.clear_owed   = 1'b0;
    return m;
  endfunction
  int     order_queue [     NumBanks] [$];
  int     fill_queue  [     NumBanks] [$];
  // Entries whose tracker went ahead through the urgent entry stay in the
  // queue until their grant, which has no F2
  bit     fill_gone   [     NumBanks] [$];
  int     flush_queue [            $];
  longint credit_taken[NumPartitions];
  longint credit_back [NumPartitions];

  typedef struct {
    longint cyc;
    int     lane;
    int     part;
  } credit_exp_t;

  typedef struct {
    longint   cyc;
    int       port;
    int       slot;
    trk_idx_t trk;
    bit       retry;
  } wake_exp_t;

  typedef struct {
    longint     cyc;
    int         bank;
    trk_idx_t   trk;
    line_addr_t addr;
  } release_exp_t;

  typedef struct {
    longint cyc;
    int     bank;
    int     trk;
  } grant_exp_t;

  typedef struct {
    longint   cyc;
    trk_idx_t trk;
  } cancel_exp_t;

  // Merge wakes the trackers owe, in any order between trackers
  typedef struct {
    longint   cyc;
    trk_idx_t trk;
    bit [7:0] ports;
    bit       retry;
    bit       primary;
  } mwake_exp_t;

  mwake_exp_t   mwake_exp             [$];
  merge_back_t  back_next             [NumPorts];
  credit_exp_t  credit_exp            [$];
  wake_exp_t    wake_exp              [$];
  release_exp_t release_exp           [$];
  grant_exp_t   grant_exp             [$];
  cancel_exp_t  cancel_exp            [$];
  int           pending_replay_release[$];
  longint       loop_max;
  int           skew_left;
  longint       skew_last_alloc;
  longint       first_go_cyc;
  longint       loop_count;
  longint       loop_sum;

  // ===========================================================================
  // Host model
  // ===========================================================================
  typedef struct {
    longint     due;
    h2d_rsp_t   rsp;
    bit         error;
    proto_err_e error_kind;
    bit         real_go;
  } rsp_item_t;

  typedef struct {
    longint     due;
    h2d_data_t  data;
    bit         error;
    proto_err_e error_kind;
  } data_item_t;

  typedef struct {
    proto_err_e kind;
    cqid_t      cqid;
    longint     cyc;
  } proto_exp_t;

  rsp_item_t  rsp_list          [$];
  data_item_t data_list         [$];
  rsp_item_t  rsp_urgent        [$];
  data_item_t data_urgent       [$];
  proto_exp_t proto_exp         [$];
  int         host_rsp_credits;
  int         host_data_credits;
  int         d2h_owed;
  longint     starve_until;
  longint     last_error_cyc;
  int         pull_queue        [$];
  longint     pull_due          [$];
  longint     data_lines;
  longint     evict_sent;
  longint     evict_seen;

  // Protocol error bursts, counted rather than matched one by one
  typedef enum int {
    BurstNone,
    BurstRsp,
    BurstData,
    BurstPair
  } burst_e;

  burst_e     burst_plan        [$];
  longint     burst_sent;
  longint     burst_seen;
  proto_err_t burst_first;

  function automatic line_data_t random_line();
    line_data_t line;
    for (int w = 0; w < LineWidth / 32; w++) begin
      line[w*32+:32] = $urandom;
    end
    return line;
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic cqid_t trk_cqid(trk_idx_t trk);
    cqid_fields_t fields;
    fields.kind  = CqidTracker;
    fields.index = (CqidWidth - 1)'(trk);
    return cqid_t'(fields);
  endfunction

  // Opcode table written out independently of the design
  function automatic d2h_req_opcode_e expected_opcode(trk_kind_e kind);
    d2h_req_opcode_e op;
    case (kind)
      TrkRdShared:    op = D2hRdShared;
      TrkRdAny:       op = D2hRdAny;
      TrkRdCurr:      op = D2hRdCurr;
      TrkRdOwn:       op = D2hRdOwn;
      TrkRdOwnNoData: op = D2hRdOwnNoData;
      TrkItoMWr:      op = D2hItoMWr;
      TrkWrCur:       op = D2hWrCur;
      TrkWrInv:       op = D2hWrInv;
      TrkClFlush:     op = D2hClFlush;
      default:        op = D2hCacheFlushed;
    endcase
    return op;
  endfunction

  function automatic bit kind_cacheable(trk_kind_e kind);
    return kind == TrkRdShared || kind == TrkRdAny || kind == TrkRdOwn || kind == TrkRdOwnNoData;
  endfunction

  function automatic bit kind_write(trk_kind_e kind);
    return kind == TrkItoMWr || kind == TrkWrCur || kind == TrkWrInv;
  endfunction

  function automatic bit kind_flush(trk_kind_e kind);
    return kind == TrkClFlush || kind == TrkCacheFlush;
  endfunction

  function automatic bit state_cacheable(go_state_e state);
    return state == GoS || state == GoE || state == GoM;
  endfunction

  function automatic mesi_e state_mesi(go_state_e state);
    case (state)
      GoS:     return MesiS;
      GoE:     return MesiE;
      GoM:     return MesiM;
      default: return MesiI;
    endcase
  endfunction

  // GO-I on an RdOwn or RdOwnNoData that carries a write re-issues the write
  function automatic bit reissues(int t);
    return (tm[t].kind == TrkRdOwn || tm[t].kind == TrkRdOwnNoData) && tm[t].pkind == OpWrite &&
           tm[t].go == GoI;
  endfunction

  // Merge table, written out from the specification
  function automatic bit expect_accepts(int id, int t);
    bit class_ok;
    class_ok = (reqs[id].pkind == OpRead &&
                tm[t].kind inside {TrkRdShared, TrkRdAny, TrkRdOwn, TrkRdOwnNoData}) ||
               (reqs[id].pkind inside {OpWrite, OpAtomic} &&
                tm[t].kind inside {TrkRdOwn, TrkRdOwnNoData});
    return tm[t].live && tm[t].addr_live && !tm[t].complete && !tm[t].snoop &&
           tm[t].part == reqs[id].part && class_ok;
  endfunction

  // The port of a merged request keeps nothing else of that line in flight
  function automatic bit merge_wanted(int id, int b, int t);
    return !reqs[id].replay && !reqs[id].hit_op && look_t2(b).accepts_merge &&
        reqs[id].tkind inside {TrkRdShared, TrkRdAny, TrkRdOwn, TrkRdOwnNoData} &&
        reqs[id].pkind inside {OpRead, OpWrite, OpAtomic} && tm[t].live && tm[t].req >= 0 &&
        reqs[tm[t].req].port != reqs[id].port && !tm[t].merged[reqs[id].port] &&
        !port_line_busy(id) && ((reqs[id].slot + int'(cyc % 4)) % 4 != 0);
  endfunction

  function automatic bit port_line_busy(int id);
    for (int k = 0; k < SlotsPerPort; k++) begin
      int other;
      other = reqs[id].port * SlotsPerPort + k;
      if (other != id && reqs[other].state != ReqFree && reqs[other].addr == reqs[id].addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Replay of a tracker's own primary or merged request
  function automatic bit own_replay(int id);
    int t;
    t = int'(reqs[id].trk);
    if (!reqs[id].replay || !tm[t].live || tm[t].addr != reqs[id].addr) return 1'b0;
    return (tm[t].replay_wait && tm[t].req == id) ||
           (tm[t].woken && tm[t].merged[reqs[id].port] && tm[t].merged_req[reqs[id].port] == id);
  endfunction

  function automatic set_idx_t addr_set(line_addr_t addr);
    return set_idx_t'(addr[BankWidth+:SetWidth]);
  endfunction

  task automatic fail(string text);
    $fatal(1, "tb_mshr: cycle %0d: %s", cyc, text);
  endtask
  // ===========================================================================
  // Request generation
  // ===========================================================================
  function automatic int find_free_req();
    int start;
    start = int'($urandom_range(NumReqs - 1));
    for (int i = 0; i < NumReqs; i++) begin
      int id;
      id = (start + i) % NumReqs;
      if (reqs[id].state == ReqFree) begin
        return id;
      end
    end
    return -1;
  endfunction

  task automatic new_request(int id, int bank, trk_kind_e kind, op_kind_e pkind, bit hit_op);
    reqs[id].state    = ReqWaitIssue;
    reqs[id].bank     = bank;
    reqs[id].line     = int'($urandom_range(LinesPerBank - 1));
    reqs[id].addr     = line_addr[bank][reqs[id].line];
    reqs[id].port     = id / SlotsPerPort;
    reqs[id].slot     = id % SlotsPerPort;
    // Two ports share each partition, so that their requests can merge
    reqs[id].part     = part_idx_t'(reqs[id].port % ((NumPartitions + 1) / 2));
    reqs[id].tkind    = kind;
    reqs[id].pkind    = pkind;
    reqs[id].hit_op   = hit_op;
    reqs[id].replay   = 1'b0;
    reqs[id].trk      = '0;
    reqs[id].ready_at = cyc + 1;
    reqs_started++;
  endtask

  task automatic random_request(int id, int bank);
    int pick;
    pick = int'($urandom_range(99));
    if (pick < 8) begin
      new_request(id, bank, TrkRdShared, OpRead, 1'b1);
    end else if (pick < 33) begin
      new_request(id, bank, TrkRdShared, OpRead, 1'b0);
    end else if (pick < 41) begin
      new_request(id, bank, TrkRdAny, OpRead, 1'b0);
    end else if (pick < 51) begin
      new_request(id, bank, TrkRdCurr, OpRead, 1'b0);
    end else if (pick < 59) begin
      new_request(id, bank, TrkRdOwn, OpWrite, 1'b0);
    end else if (pick < 64) begin
      new_request(id, bank, TrkRdOwn, OpAtomic, 1'b0);
    end else if (pick < 72) begin
      new_request(id, bank, TrkRdOwnNoData, OpWrite, 1'b0);
    end else if (pick < 78) begin
      new_request(id, bank, TrkItoMWr, OpWrite, 1'b0);
    end else if (pick < 83) begin
      new_request(id, bank, TrkWrCur, OpWrite, 1'b0);
    end else if (pick < 89) begin
      new_request(id, bank, TrkWrInv, OpWrite, 1'b0);
    end else if (pick < 96) begin
      new_request(id, bank, TrkClFlush, OpClFlush, 1'b0);
    end else begin
      new_request(id, bank, TrkCacheFlush, OpCacheFlush, 1'b0);
    end
  endtask

  // Pick the next operation for each bank, replays first
  task automatic issue_ops();
    int snoop_bank;
    if (generate_new) begin
      int waiting[NumBanks];
      for (int b = 0; b < NumBanks; b++) begin
        waiting[b] = 0;
      end
      for (int id = 0; id < NumReqs; id++) begin
        if (reqs[id].state == ReqWaitIssue) waiting[reqs[id].bank]++;
      end
      for (int k = 0; k < NumBanks; k++) begin
        int b;
        b = int'((cyc + longint'(k)) % longint'(NumBanks));
        if (chance(
                new_percent
            ) && waiting[b] < 6 && (mode != ModeSkew || (b == 0 && skew_left > 0))) begin
          int id;
          id = find_free_req();
          if (id >= 0) begin
            if (mode == ModeSkew) begin
              skew_left--;
            end
            if (mode == ModeRandom) begin
              random_request(id, b);
            end else begin
              new_request(id, b, TrkRdShared, OpRead, 1'b0);
              reqs[id].line = int'(reqs_started % longint'(LinesPerBank));
              reqs[id].addr = line_addr_t'({$urandom, $urandom});
              reqs[id].addr[BankWidth-1:0] = BankWidth'(b);
              reqs[id].addr[BankWidth+:SetWidth] = SetWidth'(reqs[id].line);
            end
          end
        end
      end
    end
    snoop_bank = issue_snoop();
    for (int b = 0; b < NumBanks; b++) begin
      int best;
      best = -1;
      for (int id = 0; id < NumReqs; id++) begin
        if (b != snoop_bank && reqs[id].bank == b && reqs[id].ready_at <= cyc + 1 &&
            (reqs[id].state == ReqWaitIssue || reqs[id].state == ReqReplayWait)) begin
          if (best < 0 || (reqs[id].state == ReqReplayWait && reqs[best].state != ReqReplayWait) ||
              (reqs[id].state == reqs[best].state && reqs[id].ready_at < reqs[best].ready_at)) begin
            best = id;
          end
        end
      end
      i_req[b]   <= best;
      i_snoop[b] <= b == snoop_bank;
      if (best >= 0) begin
        reqs[best].replay = reqs[best].state == ReqReplayWait;
        reqs[best].state  = ReqInPipe;
      end
    end
  endtask

  // A snoop takes the I slot of its tracker's bank ahead of the requests, so
  // a request to the same line often follows it by one cycle. One snoop per
  // bank is in flight.
  function automatic int issue_snoop();
    if (mode != ModeRandom || !chance(4)) return -1;
    for (int k = 0; k < 16; k++) begin
      int t;
      int b;
      t = int'($urandom_range(NumTrackers - 1));
      // Half the snoops look for a tracker that holds merged requests
      if (k < 8 && chance(50)) begin
        for (int c = 0; c < NumTrackers; c++) begin
          int u;
          u = (t + c) % NumTrackers;
          if (tm[u].live && tm[u].merged != 0 && tm[u].go_seen && state_cacheable(tm[u].go)) begin
            t = u;
            break;
          end
        end
      end
      b = tm[t].bank;
      if (tm[t].live && tm[t].addr_live && !tm[t].snoop && !i_snoop[b] && !t1_snoop[b] &&
          !t2_snoop[b] && ((tm[t].go_seen && state_cacheable(
              tm[t].go
          )) || chance(
              25
          ))) begin
        i_snoop_addr[b] <= tm[t].addr;
        return b;
      end
    end
    return -1;
  endfunction

  // Lookup-lane operation at I
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      req_t r;
      r               = reqs[i_req[b]<0?0 : i_req[b]];
      arb_tag_op_i[b] = '0;
      if (i_req[b] >= 0) begin
        arb_tag_op_i[b].valid = 1'b1;
        arb_tag_op_i[b].src = kind_flush(r.tkind) ? SrcFlush : SrcPort;
        arb_tag_op_i[b].kind   = r.pkind == OpClFlush ? OpClFlush :
                                 r.pkind == OpCacheFlush ? OpCacheFlush : r.pkind;
        arb_tag_op_i[b].addr = r.addr;
        arb_tag_op_i[b].port = port_idx_t'(r.port);
        arb_tag_op_i[b].slot = port_slot_t'(r.slot);
        arb_tag_op_i[b].part = r.part;
        arb_tag_op_i[b].replay = r.replay;
        arb_tag_op_i[b].trk = r.trk;
        arb_tag_op_i[b].credit = mode == ModeSkew && !r.replay && r.pkind == OpRead;
      end else if (i_snoop[b]) begin
        arb_tag_op_i[b].valid = 1'b1;
        arb_tag_op_i[b].src   = SrcSnoop;
        arb_tag_op_i[b].kind  = OpSnoop;
        arb_tag_op_i[b].addr  = i_snoop_addr[b];
      end
    end
  end

  // ===========================================================================
  // Tag stand-in: T3 records and the view of the op one ahead
  // ===========================================================================
  // The decision of T2 reaches the unit one cycle later, as dh_tag registers
  // it. The search result lacks the op one ahead, so the stand-in patches in
  // its own T3 record: a new tracker on the line, or a snoop parked on it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NumBanks; b++) begin
        tag_mshr_alloc_t3[b] <= '0;
        tag_mshr_merge_t3[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        tag_mshr_alloc_t3[b] <= tag_mshr_alloc_t2[b];
        tag_mshr_merge_t3[b] <= tag_mshr_merge_t2[b];
      end
    end
  end

  function automatic line_addr_t t2_addr(int b);
    if (t2_req[b] >= 0) return reqs[t2_req[b]].addr;
    return t2_snoop_addr[b];
  endfunction

  function automatic trk_lookup_t look_t2(int b);
    trk_lookup_t look;
    look = mshr_tag_lookup_t2[b];
    if ((t2_req[b] >= 0 || t2_snoop[b]) && tag_mshr_alloc_t3[b].valid &&
        tag_mshr_alloc_t3[b].kind != TrkCacheFlush && tag_mshr_alloc_t3[b].addr == t2_addr(
            b
        )) begin
      look.hit      = 1'b1;
      look.trk      = tag_mshr_alloc_t3[b].trk;
      look.kind     = tag_mshr_alloc_t3[b].kind;
      look.go_seen  = 1'b0;
      look.go_state = GoI;
      look.accepts_merge = 1'b0;
      if (t2_req[b] >= 0) begin
        req_t r;
        r = reqs[t2_req[b]];
        look.accepts_merge = r.part == tag_mshr_alloc_t3[b].part &&
            ((r.pkind == OpRead && dh_mshr_pkg::trk_merges_reads(tag_mshr_alloc_t3[b].kind)) ||
             (r.pkind inside {OpWrite, OpAtomic} && dh_mshr_pkg::trk_merges_writes(tag_mshr_alloc_t3[b].kind)));
      end
    end else if (look.hit && tag_outcome_t3[b].valid && tag_outcome_t3[b].src == SrcSnoop &&
                 tag_outcome_t3[b].outcome == OutParkTrk && tag_outcome_t3[b].trk == look.trk) begin
      look.accepts_merge = 1'b0;
    end
    return look;
  endfunction

  // Candidate 1 when the op one ahead took candidate 0
  function automatic trk_offer_t offer_t2(int b);
    if (tag_mshr_alloc_t3[b].valid &&
        tag_mshr_alloc_t3[b].trk == mshr_tag_offer[b].cand[0].trk) begin
      return mshr_tag_offer[b].cand[1];
    end
    return mshr_tag_offer[b].cand[0];
  endfunction

  // Tag stand-in: allocation at T2
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      req_t r;
      r                    = reqs[t2_req[b]<0?0 : t2_req[b]];
      tag_mshr_alloc_t2[b] = '0;
      if (t2_req[b] >= 0) begin
        if (!r.replay && !r.hit_op && offer_t2(
                b
            ).valid && (!look_t2(
                b
            ).hit || r.tkind == TrkCacheFlush)) begin
          tag_mshr_alloc_t2[b].valid        = 1'b1;
          tag_mshr_alloc_t2[b].trk          = offer_t2(b).trk;
          tag_mshr_alloc_t2[b].kind         = r.tkind;
          tag_mshr_alloc_t2[b].addr         = r.addr;
          tag_mshr_alloc_t2[b].way          = way_idx_t'(r.line % NumWays);
          tag_mshr_alloc_t2[b].cacheable    = kind_cacheable(r.tkind);
          tag_mshr_alloc_t2[b].upgrade      = 1'b0;
          tag_mshr_alloc_t2[b].primary_kind = r.pkind;
          tag_mshr_alloc_t2[b].port         = port_idx_t'(r.port);
          tag_mshr_alloc_t2[b].slot         = port_slot_t'(r.slot);
          tag_mshr_alloc_t2[b].part         = r.part;
          tag_mshr_alloc_t2[b].pull         = pull_idx_t'(r.slot);
          tag_mshr_alloc_t2[b].pull_valid   = kind_write(r.tkind);
        end else if (r.replay && r.pkind == OpWrite && tm[int'(r.trk)].live &&
                     tm[int'(r.trk)].replay_wait && reissues(
                int'(r.trk)
            )) begin
          tag_mshr_alloc_t2[b].valid        = 1'b1;
          tag_mshr_alloc_t2[b].trk          = r.trk;
          tag_mshr_alloc_t2[b].kind         = r.tkind == TrkRdOwnNoData ? TrkItoMWr : TrkWrInv;
          tag_mshr_alloc_t2[b].addr         = r.addr;
          tag_mshr_alloc_t2[b].way          = way_idx_t'(r.line % NumWays);
          tag_mshr_alloc_t2[b].primary_kind = OpWrite;
          tag_mshr_alloc_t2[b].port         = port_idx_t'(r.port);
          tag_mshr_alloc_t2[b].slot         = port_slot_t'(r.slot);
          tag_mshr_alloc_t2[b].part         = r.part;
          tag_mshr_alloc_t2[b].pull         = pull_idx_t'(r.slot);
          tag_mshr_alloc_t2[b].pull_valid   = 1'b1;
        end
      end
    end
  end

  // Tag stand-in: merge at T2
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      tag_mshr_merge_t2[b] = '0;
      if (t2_req[b] >= 0 && look_t2(b).hit) begin
        if (merge_wanted(t2_req[b], b, int'(look_t2(b).trk))) begin
          tag_mshr_merge_t2[b].valid = 1'b1;
          tag_mshr_merge_t2[b].trk   = look_t2(b).trk;
          tag_mshr_merge_t2[b].port  = port_idx_t'(reqs[t2_req[b]].port);
        end
      end
    end
  end

  task automatic drive_outcome(int b, outcome_e outcome, int id, trk_idx_t trk);
    tag_outcome_t3[b].valid   <= 1'b1;
    tag_outcome_t3[b].src     <= kind_flush(reqs[id].tkind) ? SrcFlush : SrcPort;
    tag_outcome_t3[b].kind    <= reqs[id].pkind;
    tag_outcome_t3[b].outcome <= outcome;
    tag_outcome_t3[b].port    <= port_idx_t'(reqs[id].port);
    tag_outcome_t3[b].slot    <= port_slot_t'(reqs[id].slot);
    tag_outcome_t3[b].part    <= reqs[id].part;
    tag_outcome_t3[b].addr    <= reqs[id].addr;
    tag_outcome_t3[b].trk     <= trk;
  endtask

  task automatic finish_request(int id);
    reqs[id].state = ReqFree;
    reqs_done++;
  endtask

  // Lookup check and decision for the operation now at T2
  task automatic check_t2(int b);
    int          id;
    int          live_trk;
    trk_lookup_t look;
    id   = t2_req[b];
    look = look_t2(b);
    if (id < 0) begin
      if (t2_snoop[b]) begin
        check_snoop(b);
      end else if (look.hit) begin
        fail("lookup hit without an operation");
      end
      return;
    end

    live_trk = -1;
    for (int t = 0; t < NumTrackers; t++) begin
      if (tm[t].live && tm[t].addr_live && tm[t].addr == reqs[id].addr) begin
        if (live_trk >= 0) fail("model holds two trackers for one line");
        live_trk = t;
      end
    end
    checks++;
    if ((live_trk >= 0) != look.hit) begin
      fail($sformatf(
           "lookup bank %0d line %h: hit %0b, model tracker %0d",
           b,
           reqs[id].addr,
           look.hit,
           live_trk
           ));
    end
    if (look.hit) begin
      bit        go_now;
      go_state_e go_state_now;
      go_now       = tm[live_trk].go_seen;
      go_state_now = tm[live_trk].go;
      if (look.trk != trk_idx_t'(live_trk) || look.kind != tm[live_trk].kind ||
          look.go_seen != go_now || (go_now && look.go_state != go_state_now)) begin
        fail($sformatf(
             "lookup fields: trk %0d/%0d kind %0d/%0d go %0b/%0b",
             look.trk,
             live_trk,
             look.kind,
             tm[live_trk].kind,
             look.go_seen,
             go_now
             ));
      end
    end

    if (look.hit && tm[live_trk].snoop && tm[live_trk].snoop_cyc == cyc - 1) begin
      cov[CovSnoopAhead]++;
    end
    if (look.hit && look.accepts_merge != expect_accepts(id, live_trk)) begin
      fail($sformatf(
           "tracker %0d accepts merge %0b for request %0d, model %0b",
           live_trk,
           look.accepts_merge,
           id,
           expect_accepts(
               id, live_trk
           )
           ));
    end

    if (reqs[id].replay && !kind_cacheable(reqs[id].tkind)) begin
      fail("replay of a non-cacheable request");
    end
    if (reqs[id].replay && reqs[id].pkind != OpRead && !own_replay(id)) begin
      fail("replayed write or atomic lost its tracker");
    end

    if (own_replay(id)) begin
      // Woken primary or merged request: its own tracker must still hold the line
      int  t;
      bit  primary;
      bit  last;
      t       = int'(reqs[id].trk);
      primary = tm[t].req == id;
      last    = primary && tm[t].merged == 0;
      if (!look.hit || look.trk != reqs[id].trk) fail("replayed request lost its tracker");
      // A search made before the unit saw the reserve settle still counts the
      // merged requests
      if (primary && tm[t].reserve && cyc - tm[t].settle_cyc <= 2 && mshr_tag_member_t2[b].own) begin
        last = mshr_tag_member_t2[b].last;
      end
      if (!mshr_tag_member_t2[b].own || mshr_tag_member_t2[b].last != last) begin
        fail($sformatf(
             "replay of %0d on tracker %0d: own %0b last %0b, model last %0b",
             id,
             t,
             mshr_tag_member_t2[b].own,
             mshr_tag_member_t2[b].last,
             last
             ));
      end
      if (tag_mshr_alloc_t2[b].valid) begin
        // GO-I: the same tracker goes out again as a pulled write
        tm[t].kind        = tag_mshr_alloc_t2[b].kind;
        tm[t].cacheable   = 1'b0;
        tm[t].replay_wait = 1'b0;
        tm[t].f2_done     = 1'b0;
        tm[t].sent        = 1'b0;
        tm[t].go_seen     = 1'b0;
        tm[t].go          = GoI;
        tm[t].go_plan     = GoI;
        tm[t].data_seen   = 1'b0;
        tm[t].pull_done   = 1'b0;
        tm[t].complete    = 1'b0;
        tm[t].fill_route  = 1'b0;
        order_queue[b].push_back(t);
        reqs[id].state = ReqOwned;
        drive_outcome(b, OutOwned, id, trk_idx_t'(t));
        cov[CovReissue]++;
      end else if (chance(75)) begin
        drive_outcome(b, OutDone, id, reqs[id].trk);
        if (primary && tm[t].reserve) begin
          // The settle is on its way; it clears the pending bit if this
          // decision kept it
          tm[t].served     = 1'b1;
          tm[t].clear_owed = !last;
          cov[CovReserveOwn]++;
          if (!last) cov[CovReserveClear]++;
        end else if (primary && tm[t].merged == 0) begin
          pending_replay_release.push_back(t);
        end else if (primary) begin
          // Merged requests are woken only now, or sent back at the release
          // when a snoop waits
          tm[t].served = 1'b1;
          if (tm[t].snoop) begin
            settle_send_back(t);
          end else begin
            mwake_exp.push_back('{cyc: cyc, trk: trk_idx_t'(t), ports: tm[t].merged,
                                retry: 1'b0, primary: 1'b0});
          end
        end else begin
          tm[t].merged[reqs[id].port]     = 1'b0;
          tm[t].merged_req[reqs[id].port] = -1;
          cov[CovMergeReplay]++;
          if (tm[t].merged == 0) tm[t].settling = 1'b1;
        end
        finish_request(id);
      end else if (reqs[id].pkind == OpRead || !primary) begin
        drive_outcome(b, OutRetry, id, reqs[id].trk);
        tag_outcome_t3[b].retry_both_groups <= 1'b1;
        reqs[id].state    = ReqReplayWait;
        reqs[id].ready_at = cyc + 2 + longint'($urandom_range(6));
      end else begin
        drive_outcome(b, chance(50) ? OutParkSet : OutRetry, id, reqs[id].trk);
        cov[CovReplayParked]++;
        reqs[id].state    = ReqReplayWait;
        reqs[id].ready_at = cyc + 2 + longint'($urandom_range(12));
      end
    end else if (tag_mshr_alloc_t2[b].valid) begin
      int t;
      t = int'(tag_mshr_alloc_t2[b].trk);
      if (tm[t].live) fail("allocation of a live tracker");
      tm[t]           = blank_trk();
      tm[t].live      = 1'b1;
      tm[t].addr_live = reqs[id].tkind != TrkCacheFlush;
      tm[t].req       = id;
      tm[t].kind      = reqs[id].tkind;
      tm[t].addr      = reqs[id].addr;
      tm[t].bank      = b;
      tm[t].way       = tag_mshr_alloc_t2[b].way;
      tm[t].cacheable = kind_cacheable(reqs[id].tkind);
      tm[t].pkind     = reqs[id].pkind;
      tm[t].part      = reqs[id].part;
      tm[t].alloc_cyc = cyc;
      skew_last_alloc = cyc;
      tm[t].go        = GoI;
      tm[t].go_plan   = GoI;
      order_queue[b].push_back(int'(t));
      if (reqs[id].pkind inside {OpRead, OpWrite, OpAtomic}) begin
        credit_taken[int'(reqs[id].part)]++;
      end
      reqs[id].trk   = trk_idx_t'(t);
      reqs[id].state = ReqOwned;
      drive_outcome(b, OutOwned, id, trk_idx_t'(t));
    end else if (tag_mshr_merge_t2[b].valid) begin
      int t;
      t = int'(look.trk);
      tm[t].merged[reqs[id].port]     = 1'b1;
      tm[t].merged_req[reqs[id].port] = id;
      reqs[id].trk                    = look.trk;
      reqs[id].state                  = ReqMerged;
      drive_outcome(b, OutOwned, id, look.trk);
      cov[CovMerge]++;
    end else if (look.hit && !reqs[id].hit_op) begin
      cov[CovParkTrk]++;
      if (tm[int'(look.trk)].alloc_cyc == cyc - 1) cov[CovParkRecent]++;
      drive_outcome(b, OutParkTrk, id, look.trk);
      reqs[id].state    = ReqParked;
      reqs[id].trk      = look.trk;
      reqs[id].park_cyc = cyc;
    end else if (look.hit) begin
      drive_outcome(b, OutParkTrk, id, look.trk);
      reqs[id].state    = ReqParked;
      reqs[id].trk      = look.trk;
      reqs[id].park_cyc = cyc;
    end else if (reqs[id].hit_op || (reqs[id].replay && reqs[id].pkind == OpRead)) begin
      // Served as a hit; the stray tracker field must release nothing, even
      // when it names a tracker that waits for the replay of this line
      int stray;
      stray = int'($urandom_range(NumTrackers - 1));
      for (int t = 0; t < NumTrackers; t++) begin
        if (tm[t].live && tm[t].replay_wait && tm[t].addr == reqs[id].addr &&
            !tm[t].merged[reqs[id].port]) begin
          stray = t;
        end
      end
      if (tm[stray].live && tm[stray].addr == reqs[id].addr && tm[stray].merged[reqs[id].port]) begin
        stray = (stray + 1) % NumTrackers;
      end
      drive_outcome(b, OutDone, id, trk_idx_t'(stray));
      finish_request(id);
    end else begin
      drive_outcome(b, OutRetry, id, '0);
      reqs[id].state    = ReqWaitIssue;
      reqs[id].ready_at = cyc + 1 + longint'($urandom_range(4));
    end
  endtask
  // ===========================================================================
  // Tracker completion, from the messages the trackers receive
  // ===========================================================================
  typedef struct {
    longint   cyc;
    int       lane;
    int       part;
    trk_idx_t trk;
    longint   alloc_cyc;
  } credit_full_t;

  credit_full_t credit_list[$];

  task automatic try_complete(int t);
    bit done;
    if (tm[t].complete) return;
    case (tm[t].kind)
      TrkRdCurr: done = tm[t].data_seen;
      TrkRdShared, TrkRdAny, TrkRdOwn: done = tm[t].go_seen && tm[t].data_seen;
      TrkItoMWr, TrkWrCur, TrkWrInv: done = tm[t].go_seen && (tm[t].pull_done || tm[t].go == GoErr);
      default: done = tm[t].go_seen;
    endcase
    if (!done) return;
    tm[t].complete = 1'b1;
    tm[t].complete_cyc = cyc;
    tm[t].fill_route   = (tm[t].kind == TrkRdShared || tm[t].kind == TrkRdAny ||
                          tm[t].kind == TrkRdOwn) && state_cacheable(tm[t].go);
    if (tm[t].fill_route) begin
      fill_queue[tm[t].bank].push_back(t);
      fill_gone[tm[t].bank].push_back(1'b0);
    end else if (kind_flush(tm[t].kind)) begin
      flush_queue.push_back(t);
    end
  endtask

  task automatic monitor_receive();
    if (h2drx_mshr_go.valid) begin
      int t;
      t = int'(h2drx_mshr_go.trk);
      if (!tm[t].live || !tm[t].expects_go || tm[t].go_seen)
        fail($sformatf("unexpected GO for %0d", t));
      if (h2drx_mshr_go.state != tm[t].go_plan) begin
        fail($sformatf("GO state %0d for %0d, host meant %0d", h2drx_mshr_go.state, t, tm[t].go_plan
             ));
      end
      tm[t].go_seen = 1'b1;
      tm[t].go      = h2drx_mshr_go.state;
      if (tm[t].expects_data) begin
        if (tm[t].data_seen) cov[CovDataFirst]++;
        else if (h2drx_mshr_data.valid && h2drx_mshr_data.trk == trk_idx_t'(t)) cov[CovSameCycle]++;
        else cov[CovGoFirst]++;
      end
      if (kind_write(tm[t].kind) && tm[t].go == GoErr && !tm[t].pull_done) begin
        cancel_exp.push_back('{cyc: cyc + 1, trk: trk_idx_t'(t)});
        cov[CovPullCancel]++;
      end
      try_complete(t);
    end
    if (h2drx_mshr_data.valid) begin
      int t;
      t = int'(h2drx_mshr_data.trk);
      if (!tm[t].live || !tm[t].expects_data || tm[t].data_seen)
        fail($sformatf("unexpected data for %0d", t));
      if (h2drx_mshr_data_line != tm[t].line) fail("data line changed on the way in");
      tm[t].data_seen = 1'b1;
      try_complete(t);
    end
    if (evict_mshr_pull_done.valid) begin
      int t;
      t = int'(evict_mshr_pull_done.trk);
      if (tm[t].live && kind_write(tm[t].kind) && !tm[t].complete) begin
        tm[t].pull_done = 1'b1;
        try_complete(t);
      end
    end
  endtask

  // ===========================================================================
  // Release and free as the model sees it
  // ===========================================================================
  task automatic free_tracker(int t, longint decided, int lane);
    if (tm[t].addr_live) begin
      release_exp.push_back('{cyc: decided + 1, bank: tm[t].bank, trk: trk_idx_t'(t),
                            addr: tm[t].addr});
    end
    if (tm[t].pkind inside {OpRead, OpWrite, OpAtomic} && !tm[t].credit_early) begin
      credit_list.push_back('{cyc: decided + 1, lane: lane, part: int'(tm[t].part),
                            trk: trk_idx_t'(t), alloc_cyc: tm[t].alloc_cyc});
    end
    tm[t].addr_live = 1'b0;
    tm[t].live      = 1'b0;
    tm[t].f2_done   = 1'b1;
  endtask

  task automatic apply_replay_releases(int list[$]);
    foreach (list[i]) begin
      int t;
      t = list[i];
      if (!tm[t].live || !tm[t].replay_wait) fail("replay release of a tracker not waiting for it");
      // The replay free reaches the ring, release and credit a cycle after T3
      free_tracker(t, cyc + 1, tm[t].bank);
    end
  endtask

  task automatic monitor_flush_done();
    if (mshr_csr_flush_done) begin
      int t;
      cov[CovFlushDone]++;
      if (flush_queue.size() == 0) fail("flush done without a completed flush tracker");
      t = flush_queue.pop_front();
      free_tracker(t, cyc - 1, NumBanks);
      finish_request(tm[t].req);
    end
  endtask

  // ===========================================================================
  // Fill lane
  // ===========================================================================
  task automatic monitor_grants();
    for (int b = 0; b < NumBanks; b++) begin
      if (mshr_arb_fill_req[b]) begin
        if (fill_queue[b].size() == 0)
          fail($sformatf("fill request in bank %0d with nothing to fill", b));
      end
      if (mshr_arb_fill_req[b] && arb_mshr_fill_grant[b] && u_mshr.u_fill.urgent_request_q) begin
        int t;
        int pick;
        t    = int'(u_mshr.u_fill.urgent_q.trk);
        pick = -1;
        foreach (fill_queue[b][i]) begin
          if (pick < 0 && fill_queue[b][i] == t && !fill_gone[b][i]) pick = i;
        end
        if (pick < 0) fail($sformatf("urgent fill of tracker %0d not queued in bank %0d", t, b));
        else if (!tm[t].snoop)
          fail($sformatf("urgent fill of tracker %0d without a parked snoop", t));
        else if (tm[t].way[WayWidth-1] != mshr_arb_fill_group[b])
          fail("urgent fill request names the wrong way group");
        else begin
          grant_exp.push_back('{cyc: cyc + 3, bank: b, trk: t});
          fill_gone[b][pick] = 1'b1;
          cov[CovUrgentFill]++;
        end
      end else if (mshr_arb_fill_req[b] && arb_mshr_fill_grant[b]) begin
        int     pick;
        longint first;
        first = tm[fill_queue[b][0]].complete_cyc;
        pick  = -1;
        foreach (fill_queue[b][i]) begin
          int t;
          t = fill_queue[b][i];
          if (pick < 0 && tm[t].complete_cyc == first &&
              tm[t].way[WayWidth-1] == mshr_arb_fill_group[b]) begin
            pick = i;
          end
        end
        if (pick < 0) fail("fill request names the wrong way group");
        else if (fill_gone[b][pick]) begin
          fill_queue[b].delete(pick);
          fill_gone[b].delete(pick);
          cov[CovUrgentSkip]++;
          continue;
        end
        grant_exp.push_back('{cyc: cyc + 3, bank: b, trk: fill_queue[b][pick]});
        // A read primary is sure to free at F2, so its credit comes back a cycle after the grant
        begin
          int t;
          t = fill_queue[b][pick];
          if (tm[t].pkind == OpRead && tm[t].merged == 0) begin
            tm[t].credit_early = 1'b1;
            credit_list.push_back('{cyc: cyc + 1, lane: NumBanks, part: int'(tm[t].part),
                                  trk: trk_idx_t'(t), alloc_cyc: tm[t].alloc_cyc});
          end
        end
        fill_queue[b].delete(pick);
        fill_gone[b].delete(pick);
      end
    end
  endtask

  task automatic expect_wake(int t, longint at, bit retry);
    wake_exp.push_back('{cyc: at, port: reqs[tm[t].req].port, slot: reqs[tm[t].req].slot,
                       trk: trk_idx_t'(t), retry: retry});
  endtask

  task automatic monitor_f2();
    for (int b = 0; b < NumBanks; b++) begin
      if (mshr_data_fill_f2[b].valid) begin
        int pick;
        int t;
        bit writer;
        bit held;
        bit answer;
        pick = -1;
        if (grant_exp.size() == 0 || grant_exp[0].cyc != cyc || grant_exp[0].bank != b) begin
          fail("data fill three cycles after no grant");
        end
        t = grant_exp[0].trk;
        void'(grant_exp.pop_front());
        if (tm[t].way != mshr_data_fill_f2[b].way || addr_set(
                tm[t].addr
            ) != mshr_data_fill_f2[b].set) begin
          // Trackers completed in one cycle may leave in either order
          foreach (fill_queue[b][i]) begin
            int c;
            c = fill_queue[b][i];
            if (pick < 0 && !fill_gone[b][i] && tm[c].complete_cyc == tm[t].complete_cyc &&
                tm[c].way == mshr_data_fill_f2[b].way && addr_set(
                    tm[c].addr
                ) == mshr_data_fill_f2[b].set) begin
              pick = i;
            end
          end
          if (pick < 0) fail("data fill out of completion order");
          begin
            int other;
            bit early;
            other                  = fill_queue[b][pick];
            early                  = tm[t].credit_early;
            tm[t].credit_early     = tm[other].credit_early;
            tm[other].credit_early = early;
            fill_queue[b][pick]    = t;
            t                      = other;
          end
        end
        writer = tm[t].pkind == OpWrite || tm[t].pkind == OpAtomic;
        // A read primary with a snoop parked by F1 (its T3 two cycles back or
        // earlier) is freed like one without merged requests
        held = !writer && tm[t].merged != 0 && !(tm[t].snoop && tm[t].snoop_cyc <= cyc - 2);
        // Any other read is freed, and answered from the fill against a usable
        // return slot credit or woken to be presented again without one
        answer = 1'b0;
        if (!writer && !held) begin
          int p;
          int id;
          id     = tm[t].req;
          p      = reqs[id].port;
          answer = 1'b1;
          if (credit_reserve[p] && credit_slot[p] == reqs[id].slot) begin
            credit_reserve_used[p] = 1'b1;
          end else if (credit_count[p] > 0) begin
            credit_general_used[p] = 1'b1;
          end else begin
            answer = 1'b0;
          end
          if (mshr_port_cpl.valid != answer || (answer && (
              mshr_port_cpl.port != port_idx_t'(p) || mshr_port_cpl.slot != port_slot_t'(reqs[id].slot) ||
              mshr_port_cpl.resp != AxiRespOkay || !mshr_port_cpl.has_data ||
              mshr_port_cpl_line != tm[t].line))) begin
            fail($sformatf(
                 "read of tracker %0d: answer at F2 %0b, model %0b", t, mshr_port_cpl.valid, answer
                 ));
          end
          fill_cpl_cyc = cyc;
        end
        if (mshr_data_fill_line_f2[b] != tm[t].line) fail("fill line differs from host data");
        if (!mshr_tag_fill_f2[b].valid || mshr_tag_fill_f2[b].state != state_mesi(
                tm[t].go
            ) || mshr_tag_fill_f2[b].keep != (writer || held) || mshr_tag_fill_f2[b].pending_only ||
                mshr_tag_fill_f2[b].kept != (!writer && !held && !answer) ||
                mshr_tag_fill_f2[b].way != tm[t].way || mshr_tag_fill_f2[b].set != addr_set(
                tm[t].addr
            )) begin
          fail("fill state update wrong");
        end
        checks++;
        if (writer) begin
          expect_wake(t, cyc + 1, 1'b0);
          tm[t].replay_wait = 1'b1;
          tm[t].f2_done     = 1'b1;
        end else if (held) begin
          // The read primary keeps its tracker and is woken by the merge wake
          tm[t].replay_wait = 1'b1;
          tm[t].f2_done     = 1'b1;
          mwake_exp.push_back('{cyc: cyc, trk: trk_idx_t'(t),
                              ports: 8'(1) << reqs[tm[t].req].port, retry: 1'b0, primary: 1'b1});
          cov[CovMergeHeldRead]++;
        end else begin
          // Merged requests of a released read go back at its release broadcast
          if (tm[t].merged != 0) cov[CovSnoopReadFree]++;
          if (answer) begin
            finish_request(tm[t].req);
            cov[CovFillAnswer]++;
          end else begin
            expect_wake(t, cyc + 1, 1'b0);
            cov[CovFillWake]++;
          end
          free_tracker(t, cyc, NumBanks);
        end
      end else if (mshr_tag_fill_f2[b].valid && mshr_tag_fill_f2[b].pending_only) begin
        if (!u_mshr.fill_free_f2.valid || !tm[int'(u_mshr.fill_free_f2.trk)].settling) begin
          fail("pending clear without a settled tracker");
        end
      end else if (mshr_tag_fill_f2[b].valid) begin
        int t;
        t = -1;
        for (int c = 0; c < NumTrackers; c++) begin
          if (tm[c].live && tm[c].complete && !tm[c].fill_route && !tm[c].f2_done &&
              tm[c].cacheable && tm[c].bank == b && tm[c].way == mshr_tag_fill_f2[b].way &&
              addr_set(
                  tm[c].addr
              ) == mshr_tag_fill_f2[b].set) begin
            t = c;
          end
        end
        if (t < 0) fail("state update for no tracker");
        if (tm[t].kind == TrkRdOwnNoData && state_cacheable(tm[t].go)) begin
          if (mshr_tag_fill_f2[b].state != state_mesi(tm[t].go) || !mshr_tag_fill_f2[b].keep) begin
            fail("RdOwnNoData state update wrong");
          end
          cov[CovNoDataFill]++;
          tm[t].replay_wait = 1'b1;
          tm[t].f2_done     = 1'b1;
          expect_wake(t, cyc + 1, 1'b0);
        end else if (reissues(t)) begin
          if (mshr_tag_fill_f2[b].state != MesiI || mshr_tag_fill_f2[b].keep) begin
            fail("GO-I before a re-issue must invalidate the pending way");
          end
          if (cpl_due().valid) fail("completion for a write that is re-issued");
          tm[t].replay_wait = 1'b1;
          tm[t].f2_done     = 1'b1;
          expect_wake(t, cyc + 1, 1'b0);
          if (tm[t].merged != 0) begin
            mwake_exp.push_back('{cyc: cyc, trk: trk_idx_t'(t), ports: tm[t].merged,
                                retry: 1'b1, primary: 1'b0});
          end
        end else begin
          if (mshr_tag_fill_f2[b].state != MesiI || mshr_tag_fill_f2[b].keep) begin
            fail("failed GO must invalidate the pending way");
          end
          cov[CovFailedInvalidate]++;
          if (tm[t].merged != 0) begin
            mwake_exp.push_back('{cyc: cyc, trk: trk_idx_t'(t), ports: tm[t].merged,
                                retry: 1'b1, primary: 1'b0});
          end
          if (!cpl_due().valid || cpl_due().port != port_idx_t'(reqs[tm[t].req].port) ||
              cpl_due().slot != port_slot_t'(reqs[tm[t].req].slot)) begin
            fail("invalidation without its completion");
          end
        end
        checks++;
      end
    end
    if (grant_exp.size() != 0 && grant_exp[0].cyc < cyc) fail("granted fill never reached F2");
  endtask

  // ===========================================================================
  // Completions to ports
  // ===========================================================================
  // A snoop waits: the tracker settles and its merged requests go back to
  // their ports at the release
  task automatic settle_send_back(int t);
    tm[t].merged   = '0;
    tm[t].settling = 1'b1;
    for (int p = 0; p < 8; p++) tm[t].merged_req[p] = -1;
    cov[CovSnoopSendBack]++;
  endtask

  // A snoop parked on a filled read tracker after its primary was woken: the
  // tracker settles, and the line stays pending for the primary's replay
  task automatic settle_reserve(int t);
    settle_send_back(t);
    tm[t].reserve    = 1'b1;
    tm[t].settle_cyc = cyc;
    cov[CovReserveSettle]++;
  endtask

  // A tracker with merged requests stays until its send-back wake has left
  task automatic settle_or_free(int t);
    if (tm[t].merged != 0) begin
      tm[t].served      = 1'b1;
      tm[t].replay_wait = 1'b1;
      tm[t].f2_done     = 1'b1;
    end else begin
      free_tracker(t, cyc, NumBanks);
    end
  endtask

  // The completion due at F2 is taken from the fill lane, because one without a
  // usable credit never reaches the port
  function automatic port_cpl_t cpl_due();
    port_cpl_t due;
    due       = '0;
    due.valid = u_mshr.u_fill.f2_q.valid && u_mshr.u_fill.f2_q.cpl_valid;
    due.port  = u_mshr.u_fill.f2_q.port;
    due.slot  = u_mshr.u_fill.f2_q.slot;
    return due;
  endfunction

  task automatic monitor_cpl();
    int        id;
    int        t;
    int        p;
    bit        nc_read;
    bit        own_failed;
    bit        is_write;
    bit        failed;
    axi_resp_e resp;
    bit        has_data;
    bit        ready;
    port_cpl_t due;
    due = cpl_due();
    // The answer of a read from its fill is checked at F2
    if (fill_cpl_cyc == cyc) return;
    if (!due.valid) begin
      if (mshr_port_cpl.valid) fail("completion with no tracker at F2");
      return;
    end
    id = int'(due.port) * SlotsPerPort + int'(due.slot);
    if (reqs[id].state != ReqOwned) fail("completion for a port slot without a tracker");
    t = int'(reqs[id].trk);
    if (!tm[t].live || !tm[t].complete || tm[t].fill_route || tm[t].req != id) begin
      fail("completion for a tracker that is not done");
    end
    nc_read    = tm[t].kind == TrkRdCurr ||
                 ((tm[t].kind == TrkRdShared || tm[t].kind == TrkRdAny) && !state_cacheable(
        tm[t].go));
    own_failed = (tm[t].kind == TrkRdOwn || tm[t].kind == TrkRdOwnNoData) &&
        !state_cacheable(tm[t].go) && !reissues(t);
    is_write = kind_write(tm[t].kind);
    if (!nc_read && !own_failed && !is_write) fail("completion for a tracker that has none");
    failed   = own_failed || (tm[t].kind != TrkRdCurr && tm[t].go == GoErr);
    resp     = failed ? AxiRespSlvErr : AxiRespOkay;
    has_data = nc_read || (own_failed && tm[t].pkind == OpAtomic);

    // A completion without data needs no slot and is always delivered. A read
    // line takes the port's reserve credit when it names the slot, and a
    // general credit otherwise.
    p     = int'(due.port);
    ready = 1'b1;
    if (nc_read) begin
      if (credit_reserve[p] && credit_slot[p] == int'(due.slot)) begin
        credit_reserve_used[p] = 1'b1;
        cov[CovReserveCredit]++;
      end else if (credit_count[p] > 0) begin
        credit_general_used[p] = 1'b1;
      end else begin
        ready = 1'b0;
      end
    end
    if (mshr_port_cpl.valid != ready) begin
      fail($sformatf("completion delivered %0b with a usable credit %0b", mshr_port_cpl.valid, ready
           ));
    end

    if (ready) begin
      if (mshr_port_cpl.port != due.port || mshr_port_cpl.slot != due.slot ||
          mshr_port_cpl.resp != resp || mshr_port_cpl.has_data != has_data) begin
        fail($sformatf(
             "completion resp %0d/%0d data %0b/%0b kind %0d go %0d",
             mshr_port_cpl.resp,
             resp,
             mshr_port_cpl.has_data,
             has_data,
             tm[t].kind,
             tm[t].go
             ));
      end
      if (has_data) begin
        line_data_t line;
        line = (nc_read && !failed) ? tm[t].line : {LineWidth{1'b1}};
        if (mshr_port_cpl_line != line) fail("completion line wrong");
      end
    end
    if (tm[t].cacheable && !mshr_tag_fill_f2[tm[t].bank].valid)
      fail("failed cacheable GO left the way pending");
    checks++;
    if (ready) begin
      settle_or_free(t);
      finish_request(id);
    end else begin
      settle_or_free(t);
      expect_wake(t, cyc + 1, 1'b1);
      cov[CovRetryWake]++;
    end
    if (nc_read) cov[CovNonCacheable]++;
    if (tm[t].kind == TrkRdCurr) cov[CovRdCurr]++;
  endtask

  // ===========================================================================
  // Return slot credits
  // ===========================================================================
  // The credits of the cycle just ended are applied first: a recall takes back
  // a general credit only when one is left after this cycle's use. The credits
  // of the next cycle are then drawn at random, a general credit with a third
  // of the chance ready_percent, and a reserve credit for an owned request.
  task automatic credit_drive();
    for (int p = 0; p < NumPorts; p++) begin
      port_credit_t now_credit;
      port_credit_t next_credit;
      int           owned[$];
      now_credit = port_mshr_cpl_credit[p];
      if (now_credit.recall && credit_count[p] > int'(credit_general_used[p])) begin
        credit_count[p]--;
      end
      credit_count[p] += int'(now_credit.grant) - int'(credit_general_used[p]);
      if (credit_reserve_used[p] || now_credit.reserve_recall) credit_reserve[p] = 1'b0;
      if (now_credit.reserve_grant) begin
        credit_reserve[p] = 1'b1;
        credit_slot[p]    = int'(now_credit.reserve_slot);
      end
      credit_general_used[p] = 1'b0;
      credit_reserve_used[p] = 1'b0;

      owned.delete();
      next_credit = '0;
      if (credit_count[p] < int'(CplCreditMax) && chance(ready_percent / 3)) begin
        next_credit.grant = 1'b1;
      end else if (credit_count[p] > 0 && chance(100 - ready_percent)) begin
        next_credit.recall = 1'b1;
      end
      if (credit_reserve[p]) begin
        next_credit.reserve_recall = chance(5);
      end else if (chance(30)) begin
        for (int k = 0; k < SlotsPerPort; k++) begin
          if (reqs[p*SlotsPerPort+k].state == ReqOwned) owned.push_back(k);
        end
        if (owned.size() != 0) begin
          next_credit.reserve_grant = 1'b1;
          next_credit.reserve_slot  = port_slot_t'(owned[$urandom_range(owned.size() - 1)]);
        end
      end
      port_mshr_cpl_credit[p] <= next_credit;
    end
  endtask

  // ===========================================================================
  // Wakes, credits, releases, pull cancels, protocol errors
  // ===========================================================================
  task automatic monitor_wake();
    if (mshr_port_wake.valid) begin
      int pick;
      int id;
      pick = -1;
      foreach (wake_exp[i]) begin
        if (pick < 0 && wake_exp[i].cyc == cyc && wake_exp[i].port == int'(mshr_port_wake.port) &&
            wake_exp[i].slot == int'(mshr_port_wake.slot) && wake_exp[i].trk == mshr_port_wake.trk &&
            wake_exp[i].retry == mshr_port_wake.retry) begin
          pick = i;
        end
      end
      if (pick < 0) fail("unexpected wake");
      wake_exp.delete(pick);
      id = int'(mshr_port_wake.port) * SlotsPerPort + int'(mshr_port_wake.slot);
      reqs[id].state    = mshr_port_wake.retry ? ReqWaitIssue : ReqReplayWait;
      reqs[id].ready_at = cyc + 1 + longint'($urandom_range(mode == ModeRandom ? 10 : 0));
      checks++;
    end
    foreach (wake_exp[i]) begin
      if (wake_exp[i].cyc < cyc) fail("expected wake missing");
    end
  endtask

  // Merge wakes: the ports named, replay or send back, and reads without a slot
  task automatic monitor_merge_wake();
    for (int p = 0; p < NumPorts; p++) begin
      back_next[p] = '0;
    end
    if (mshr_port_merge_wake.valid) begin
      int pick;
      int t;
      pick = -1;
      t    = int'(mshr_port_merge_wake.trk);
      foreach (mwake_exp[i]) begin
        if (pick < 0 && mwake_exp[i].trk == mshr_port_merge_wake.trk) pick = i;
      end
      if (pick < 0) fail($sformatf("unexpected merge wake for tracker %0d", t));
      // Merged requests not yet woken go back when a snoop has parked by the
      // cycle the wake left
      if (!mwake_exp[pick].primary && !mwake_exp[pick].retry && tm[t].snoop &&
          tm[t].snoop_cyc <= cyc - 2) begin
        mwake_exp[pick].retry = 1'b1;
        cov[CovSnoopWakeRetry]++;
      end
      if (mshr_port_merge_wake.ports[NumPorts-1:0] != mwake_exp[pick].ports[NumPorts-1:0] ||
          mshr_port_merge_wake.retry != mwake_exp[pick].retry) begin
        fail($sformatf(
             "merge wake for %0d: ports %b retry %0b, model %b %0b",
             t,
             mshr_port_merge_wake.ports,
             mshr_port_merge_wake.retry,
             mwake_exp[pick].ports,
             mwake_exp[pick].retry
             ));
      end
      if (mwake_exp[pick].primary) begin
        int id;
        id = tm[t].req;
        if (chance(25)) begin
          // No return slot: the primary read goes back and the merged ones follow
          back_next[reqs[id].port] = '{valid: 1'b1, trk: trk_idx_t'(t)};
          reqs[id].state    = ReqWaitIssue;
          reqs[id].replay   = 1'b0;
          reqs[id].ready_at = cyc + 2;
          tm[t].served      = 1'b1;
          tm[t].primary_back = 1'b1;
          // The back reaches the tracker next cycle and sees snoops parked before this one
          if (tm[t].snoop && tm[t].snoop_cyc < cyc) begin
            settle_send_back(t);
          end else begin
            mwake_exp.push_back('{cyc: cyc, trk: trk_idx_t'(t), ports: tm[t].merged,
                                retry: 1'b0, primary: 1'b0});
          end
          cov[CovMergeBack]++;
        end else begin
          reqs[id].state      = ReqReplayWait;
          reqs[id].ready_at   = cyc + 1 + longint'($urandom_range(6));
          tm[t].primary_woken = 1'b1;
          // A snoop parked by now settles the tracker two cycles after the
          // wake left, once no back can come
          if (tm[t].snoop) settle_reserve(t);
        end
      end else begin
        for (int p = 0; p < NumPorts; p++) begin
          if (mwake_exp[pick].ports[p]) begin
            int id;
            id = tm[t].merged_req[p];
            if (id < 0 || reqs[id].state != ReqMerged) fail("merge wake for a port not merged");
            if (mwake_exp[pick].retry || (reqs[id].pkind == OpRead && chance(20))) begin
              if (!mwake_exp[pick].retry) begin
                back_next[p] = '{valid: 1'b1, trk: trk_idx_t'(t)};
                cov[CovMergeBack]++;
              end else begin
                cov[CovMergeRetry]++;
              end
              reqs[id].state        = ReqWaitIssue;
              reqs[id].replay       = 1'b0;
              reqs[id].ready_at     = cyc + 2;
              tm[t].merged[p]       = 1'b0;
              tm[t].merged_req[p]   = -1;
            end else begin
              reqs[id].state    = ReqReplayWait;
              reqs[id].replay   = 1'b1;
              reqs[id].ready_at = cyc + 1 + longint'($urandom_range(6));
            end
          end
        end
        if (!mwake_exp[pick].retry) tm[t].woken = 1'b1;
        if (tm[t].merged == 0 && tm[t].served) tm[t].settling = 1'b1;
      end
      mwake_exp.delete(pick);
      checks++;
    end
    foreach (mwake_exp[i]) begin
      if (mwake_exp[i].cyc + 64 < cyc)
        fail($sformatf("merge wake for %0d missing", mwake_exp[i].trk));
    end
  endtask

  // A settled tracker leaves through the fill lane's completion queue
  task automatic monitor_settle();
    if (u_mshr.fill_free_f2.valid && tm[int'(u_mshr.fill_free_f2.trk)].settling) begin
      int t;
      bit installed;
      t = int'(u_mshr.fill_free_f2.trk);
      // A line installed by the tracker loses its pending bit, and nothing
      // else, unless the bit is left to the read primary of a reserve settle.
      // The line is kept for a read primary that went back to its port.
      installed = tm[t].cacheable && state_cacheable(tm[t].go) &&
                  (!tm[t].reserve || tm[t].clear_owed);
      if (mshr_tag_fill_f2[tm[t].bank].valid != installed) begin
        fail($sformatf(
             "settle of tracker %0d: pending clear %0b, model %0b",
             t,
             mshr_tag_fill_f2[tm[t].bank].valid,
             installed
             ));
      end
      if (installed && (!mshr_tag_fill_f2[tm[t].bank].pending_only ||
                        mshr_tag_fill_f2[tm[t].bank].keep ||
                        mshr_tag_fill_f2[tm[t].bank].kept != tm[t].primary_back ||
                        mshr_tag_fill_f2[tm[t].bank].way != tm[t].way ||
                        mshr_tag_fill_f2[tm[t].bank].set != addr_set(
              tm[t].addr
          ))) begin
        fail($sformatf("settle of tracker %0d: pending clear names the wrong way", t));
      end
      if (installed) cov[CovSettleClear]++;
      tm[t].settling = 1'b0;
      free_tracker(t, cyc, NumBanks);
    end
  endtask

  // A snoop at T2 parks on the tracker found when its GO is cacheable
  task automatic check_snoop(int b);
    int          live_trk;
    trk_lookup_t look;
    bit          go_now;
    go_state_e   go_state_now;
    look     = look_t2(b);
    live_trk = -1;
    for (int t = 0; t < NumTrackers; t++) begin
      if (tm[t].live && tm[t].addr_live && tm[t].addr == t2_snoop_addr[b]) begin
        live_trk = t;
      end
    end
    checks++;
    if ((live_trk >= 0) != look.hit || (look.hit && look.trk != trk_idx_t'(live_trk))) begin
      fail($sformatf(
           "snoop lookup bank %0d line %h: hit %0b trk %0d, model tracker %0d",
           b,
           t2_snoop_addr[b],
           look.hit,
           look.trk,
           live_trk
           ));
      return;
    end

    go_now       = 1'b0;
    go_state_now = GoI;
    if (live_trk >= 0) begin
      go_now       = tm[live_trk].go_seen;
      go_state_now = tm[live_trk].go;
    end

    tag_outcome_t3[b]       <= '0;
    tag_outcome_t3[b].valid <= 1'b1;
    tag_outcome_t3[b].src   <= SrcSnoop;
    tag_outcome_t3[b].kind  <= OpSnoop;
    tag_outcome_t3[b].addr  <= t2_snoop_addr[b];
    if (live_trk >= 0 && go_now && state_cacheable(go_state_now)) begin
      tag_outcome_t3[b].outcome <= OutParkTrk;
      tag_outcome_t3[b].trk     <= trk_idx_t'(live_trk);
      tm[live_trk].snoop     = 1'b1;
      tm[live_trk].snoop_cyc = cyc;
      cov[CovSnoopWait]++;
      if (tm[live_trk].primary_woken && !tm[live_trk].served && !tm[live_trk].settling) begin
        settle_reserve(live_trk);
      end
    end else begin
      tag_outcome_t3[b].outcome <= OutSnoopDone;
    end
  endtask

  task automatic monitor_credit();
    for (int k = 0; k <= NumBanks; k++) begin
      if (mshr_arb_credit[k].valid) begin
        int pick;
        pick = -1;
        foreach (credit_list[i]) begin
          if (pick < 0 && credit_list[i].cyc == cyc && credit_list[i].lane == k &&
              credit_list[i].part == int'(mshr_arb_credit[k].part)) begin
            pick = i;
          end
        end
        if (pick < 0) fail($sformatf("unexpected credit on lane %0d", k));
        if (mode == ModeLoop || mode == ModeStream) begin
          longint loop;
          loop = cyc - credit_list[pick].alloc_cyc;
          loop_count++;
          loop_sum += loop;
          if (loop > loop_max) loop_max = loop;
          if (mode == ModeLoop && loop > longint'(LoopBudget)) begin
            fail($sformatf("tracker loop %0d cycles, budget %0d", loop, LoopBudget));
          end
        end
        credit_back[int'(mshr_arb_credit[k].part)]++;
        credit_list.delete(pick);
      end
    end
    foreach (credit_list[i]) begin
      if (credit_list[i].cyc < cyc) fail("expected credit return missing");
    end
  endtask

  task automatic monitor_release();
    for (int b = 0; b < NumBanks; b++) begin
      if (mshr_rel_trk[b].valid) begin
        int pick;
        pick = -1;
        foreach (release_exp[i]) begin
          if (pick < 0 && release_exp[i].bank == b && release_exp[i].trk == mshr_rel_trk[b].trk &&
              release_exp[i].addr == mshr_rel_trk[b].addr && release_exp[i].cyc <= cyc) begin
            pick = i;
          end
        end
        if (pick < 0)
          fail($sformatf("unexpected release of %0d in bank %0d", mshr_rel_trk[b].trk, b));
        if (release_exp[pick].cyc < cyc) cov[CovReleaseQueued]++;
        release_exp.delete(pick);
        for (int id = 0; id < NumReqs; id++) begin
          if ((reqs[id].state == ReqParked && reqs[id].trk == mshr_rel_trk[b].trk &&
               reqs[id].park_cyc < cyc) ||
              (reqs[id].state == ReqMerged && reqs[id].trk == mshr_rel_trk[b].trk)) begin
            reqs[id].replay   = 1'b0;
            reqs[id].state    = ReqWaitIssue;
            reqs[id].ready_at = cyc + 1 + longint'($urandom_range(mode == ModeRandom ? 6 : 0));
          end
        end
        checks++;
      end
    end
    foreach (release_exp[i]) begin
      if (release_exp[i].cyc + 12 < cyc) fail("release broadcast missing");
    end
  endtask

  task automatic monitor_cancel();
    if (mshr_evict_pull_cancel.valid) begin
      if (cancel_exp.size() == 0 || cancel_exp[0].cyc != cyc || cancel_exp[0].trk != mshr_evict_pull_cancel.trk) begin
        fail("unexpected pull cancel");
      end
      void'(cancel_exp.pop_front());
    end
    if (cancel_exp.size() != 0 && cancel_exp[0].cyc < cyc) fail("pull cancel missing");
  endtask

  task automatic monitor_proto();
    if (mode == ModeBurst) begin
      if (h2drx_csr_proto.valid) begin
        if (burst_seen == 0 && (h2drx_csr_proto.kind != burst_first.kind ||
                                h2drx_csr_proto.cqid != burst_first.cqid)) begin
          fail($sformatf(
               "burst: first error reported as %0d cqid %h, sent %0d cqid %h",
               h2drx_csr_proto.kind,
               h2drx_csr_proto.cqid,
               burst_first.kind,
               burst_first.cqid
               ));
        end
        burst_seen++;
      end
      return;
    end
    if (h2drx_csr_proto.valid) begin
      int pick;
      pick = -1;
      foreach (proto_exp[i]) begin
        if (pick < 0 && proto_exp[i].kind == h2drx_csr_proto.kind && proto_exp[i].cqid == h2drx_csr_proto.cqid) begin
          pick = i;
        end
      end
      if (pick < 0)
        fail($sformatf(
             "unexpected protocol error %0d cqid %h", h2drx_csr_proto.kind, h2drx_csr_proto.cqid));
      proto_exp.delete(pick);
      errors_seen++;
    end
    foreach (proto_exp[i]) begin
      if (proto_exp[i].cyc + 6 < cyc)
        fail($sformatf("protocol error %0d not reported", proto_exp[i].kind));
    end
  endtask
  // ===========================================================================
  // Host: requests in, GO and data out
  // ===========================================================================
  function automatic longint host_delay();
    if (mode == ModeRandom) begin
      return longint'($urandom_range(2, 50));
    end
    if (mode == ModeSkew) begin
      return longint'(4 * HostLoop);
    end
    return longint'(HostLoop);
  endfunction

  function automatic h2d_rsp_t make_rsp(h2d_rsp_opcode_e opcode, go_state_e state, cqid_t cqid);
    h2d_rsp_t rsp;
    rsp.opcode = opcode;
    rsp.state  = state;
    rsp.cqid   = cqid;
    rsp.uqid   = host_id_t'($urandom);
    return rsp;
  endfunction

  task automatic plan_rsp(longint due, h2d_rsp_t rsp, bit error, proto_err_e kind, bit real_go);
    rsp_list.push_back('{due: due, rsp: rsp, error: error, error_kind: kind, real_go: real_go
                       });
  endtask

  task automatic plan_data(longint due, int t);
    h2d_data_t data;
    data.cqid = trk_cqid(trk_idx_t'(t));
    data.data = tm[t].line;
    data_list.push_back('{due: due, data: data, error: 1'b0, error_kind: ProtoDataIdle});
  endtask

  task automatic host_plan(int t);
    cqid_t     cqid;
    go_state_e go;
    int        pick;
    bit        random_mode;
    random_mode        = mode == ModeRandom;
    cqid               = trk_cqid(trk_idx_t'(t));
    tm[t].line         = random_line();
    tm[t].expects_go   = tm[t].kind != TrkRdCurr;
    tm[t].expects_data = tm[t].kind inside {TrkRdShared, TrkRdAny, TrkRdCurr, TrkRdOwn};
    pick               = int'($urandom_range(99));
    case (tm[t].kind)
      TrkRdShared: begin
        go = GoS;
        if (random_mode) begin
          go = pick < 80 ? GoS : pick < 87 ? GoI : pick < 94 ? GoErr : GoE;
        end
        tm[t].go_plan = go == GoE ? GoI : go;
        plan_rsp(cyc + host_delay(), make_rsp(H2dGo, go, cqid), go == GoE, ProtoGoState, go != GoE);
        plan_data(cyc + host_delay(), t);
        if (random_mode && chance(4)) begin
          rsp_urgent.push_back('{due: cyc + 1, rsp: make_rsp(H2dWritePull, GoI, cqid),
                               error: 1'b1, error_kind: ProtoPullRead, real_go: 1'b0});
        end
      end
      TrkRdAny: begin
        go = pick < 30 ? GoS : pick < 55 ? GoE : pick < 80 ? GoM : pick < 90 ? GoI : GoErr;
        tm[t].go_plan = go;
        plan_rsp(cyc + host_delay(), make_rsp(H2dGo, go, cqid), 1'b0, ProtoGoIdle, 1'b1);
        plan_data(cyc + host_delay(), t);
      end
      TrkRdCurr: begin
        plan_data(cyc + host_delay(), t);
        if (random_mode && chance(10)) begin
          rsp_urgent.push_back('{due: cyc + 1, rsp: make_rsp(H2dGo, GoS, cqid), error: 1'b1,
                               error_kind: ProtoGoState, real_go: 1'b0});
        end
      end
      TrkRdOwn: begin
        // GO-S is not allowed for RdOwn, which is a read tracker, so it is
        // delivered as GO-I
        go = pick < 40 ? GoE : pick < 80 ? GoM : pick < 86 ? GoI : pick < 90 ? GoS : GoErr;
        if (!random_mode && go == GoS) go = GoI;
        tm[t].go_plan = go == GoS ? GoI : go;
        plan_rsp(cyc + host_delay(), make_rsp(H2dGo, go, cqid), go == GoS, ProtoGoState, go != GoS);
        plan_data(cyc + host_delay(), t);
      end
      TrkRdOwnNoData: begin
        go = pick < 40 ? GoE : pick < 80 ? GoM : pick < 90 ? GoI : GoErr;
        tm[t].go_plan = go;
        plan_rsp(cyc + host_delay(), make_rsp(H2dGo, go, cqid), 1'b0, ProtoGoIdle, 1'b1);
        // RdOwnNoData takes no data and is no read tracker, so a GO-S is
        // dropped and the request keeps waiting for its GO
        if (random_mode && chance(10)) begin
          rsp_urgent.push_back('{due: cyc + 1, rsp: make_rsp(H2dGo, GoS, cqid), error: 1'b1,
                               error_kind: ProtoGoState, real_go: 1'b0});
        end
      end
      TrkItoMWr, TrkWrCur, TrkWrInv: begin
        longint go_due;
        go_due = cyc + host_delay();
        if (pick < 65) begin
          tm[t].go_plan = GoI;
          plan_rsp(go_due, make_rsp(H2dGoWritePull, GoI, cqid), 1'b0, ProtoGoIdle, 1'b1);
        end else if (pick < 90) begin
          tm[t].go_plan = GoI;
          plan_rsp(go_due, make_rsp(H2dGo, GoI, cqid), 1'b0, ProtoGoIdle, 1'b1);
          plan_rsp(cyc + host_delay(), make_rsp(H2dWritePull, GoI, cqid), 1'b0, ProtoGoIdle, 1'b0);
        end else begin
          tm[t].go_plan = GoErr;
          plan_rsp(go_due, make_rsp(H2dGo, GoErr, cqid), 1'b0, ProtoGoIdle, 1'b1);
        end
        if (random_mode && chance(5)) begin
          rsp_urgent.push_back('{due: cyc + 1, rsp: make_rsp(H2dGo, GoE, cqid), error: 1'b1,
                               error_kind: ProtoGoState, real_go: 1'b0});
        end
      end
      default: begin
        tm[t].go_plan = GoI;
        plan_rsp(cyc + host_delay(), make_rsp(H2dGo, GoI, cqid), 1'b0, ProtoGoIdle, 1'b1);
      end
    endcase
  endtask

  // D2H Req pick: round-robin over the banks and then the eviction buffer,
  // starting after the source sent last
  int d2h_rr_next;

  task automatic monitor_d2h_pick();
    bit valid[NumBanks+1];
    bit ready[NumBanks+1];
    int want;
    int sent;
    for (int b = 0; b < NumBanks; b++) begin
      valid[b] = mshr_d2h_req_valid[b];
      ready[b] = d2h_mshr_req_ready[b];
    end
    valid[NumBanks] = evict_d2h_req_valid;
    ready[NumBanks] = d2h_evict_req_ready;

    want = -1;
    for (int i = 0; i <= NumBanks; i++) begin
      int s;
      s = (d2h_rr_next + i) % (NumBanks + 1);
      if (want < 0 && valid[s]) want = s;
    end
    sent = -1;
    for (int s = 0; s <= NumBanks; s++) begin
      if (ready[s]) begin
        if (sent >= 0) fail("D2H Req ready to two sources");
        sent = s;
      end
    end

    if (sent < 0) return;
    if (sent != want)
      fail($sformatf("D2H Req sent source %0d, round-robin expects %0d", sent, want));
    d2h_rr_next = (sent + 1) % (NumBanks + 1);
  endtask

  task automatic monitor_d2h();
    cqid_fields_t fields;
    if (!d2h_req_valid) return;
    fields = cqid_fields_t'(d2h_req.cqid);
    if (fields.kind == CqidEvict) begin
      evict_seen++;
    end else begin
      int t;
      t = int'(fields.index);
      if (t >= int'(NumTrackers) || !tm[t].live || tm[t].sent) fail("request for an idle tracker");
      if (order_queue[tm[t].bank].size() == 0 || order_queue[tm[t].bank][0] != t) begin
        fail("request out of allocation order");
      end
      void'(order_queue[tm[t].bank].pop_front());
      if (d2h_req.opcode != expected_opcode(tm[t].kind) || d2h_req.addr != tm[t].addr) begin
        fail($sformatf(
             "request opcode %0d for kind %0d or address wrong", d2h_req.opcode, tm[t].kind));
      end
      if (mode == ModeLoop && cyc - tm[t].alloc_cyc > 4)
        fail("allocation to request over 4 cycles");
      tm[t].sent     = 1'b1;
      tm[t].send_cyc = cyc;
      host_plan(t);
      checks++;
    end
    d2h_owed++;
  endtask

  // Earliest due message at or before the given cycle
  function automatic int earliest_rsp(longint at);
    int pick;
    pick = -1;
    foreach (rsp_list[i]) begin
      if (rsp_list[i].due <= at && (pick < 0 || rsp_list[i].due < rsp_list[pick].due)) pick = i;
    end
    return pick;
  endfunction

  function automatic int earliest_data(longint at);
    int pick;
    pick = -1;
    foreach (data_list[i]) begin
      if (data_list[i].due <= at && (pick < 0 || data_list[i].due < data_list[pick].due)) pick = i;
    end
    return pick;
  endfunction

  // Messages for the next cycle; one protocol error per cycle at most, so
  // that each is reported with its own fields
  task automatic host_drive();
    longint    next;
    bit        rsp_sent;
    bit        rsp_error;
    rsp_item_t rsp_item;
    next = cyc + 1;
    host_rsp_credits += int'(h2d_rsp_credit_return);
    host_data_credits += int'(h2d_data_credit_return);
    h2d_rsp_valid  <= 1'b0;
    h2d_data_valid <= 1'b0;
    rsp_sent  = 1'b0;
    rsp_error = 1'b0;

    // Response channel
    while (rsp_urgent.size() != 0 && rsp_urgent[0].due < next) void'(rsp_urgent.pop_front());
    if (host_rsp_credits > 0) begin
      int pick;
      pick = earliest_rsp(next);
      if (rsp_urgent.size() != 0 && rsp_urgent[0].due == next) begin
        rsp_item = rsp_urgent.pop_front();
        rsp_sent = 1'b1;
      end else if (pick >= 0) begin
        rsp_item = rsp_list[pick];
        rsp_list.delete(pick);
        rsp_sent = 1'b1;
      end else if (generate_new && mode == ModeRandom && chance(
              1
          ) && next - last_error_cyc > 4) begin
        cqid_fields_t idle;
        idle.kind = chance(50) ? CqidEvict : CqidTracker;
        idle.index = idle.kind == CqidEvict ? (CqidWidth - 1)'($urandom_range(NumEvictEntries - 1))
            : (CqidWidth - 1)'(NumTrackers + $urandom_range(100));
        rsp_item = '{
            due: next,
            rsp: make_rsp(chance(50) ? H2dGo : H2dWritePull, GoI, cqid_t'(idle)),
            error: 1'b1,
            error_kind: ProtoGoIdle,
            real_go: 1'b0
        };
        if (rsp_item.rsp.opcode == H2dWritePull) rsp_item.error_kind = ProtoPullIdle;
        rsp_sent = 1'b1;
      end
      if (rsp_sent) begin
        host_rsp_credits--;
        h2d_rsp_valid <= 1'b1;
        h2d_rsp       <= rsp_item.rsp;
        if (rsp_item.error) begin
          cqid_fields_t named;
          named = cqid_fields_t'(rsp_item.rsp.cqid);
          if (rsp_item.error_kind == ProtoGoState && named.kind == CqidTracker &&
              int'(named.index) < NumTrackers && tm[int'(named.index)].live) begin
            if (tm[int'(named.index)].kind == TrkRdOwnNoData) cov[CovNoDataGoS]++;
            if (tm[int'(named.index)].kind == TrkRdOwn) cov[CovOwnGoS]++;
          end
          proto_exp.push_back('{kind: rsp_item.error_kind, cqid: rsp_item.rsp.cqid, cyc: next});
          errors_injected++;
          last_error_cyc = next;
          rsp_error      = 1'b1;
        end else if (rsp_item.real_go && mode == ModeRandom && chance(
                3
            ) && next - last_error_cyc > 4) begin
          rsp_urgent.push_front('{due: next + 1, rsp: make_rsp(H2dGo, GoI, rsp_item.rsp.cqid),
                                error: 1'b1, error_kind: ProtoGoTwice, real_go: 1'b0});
        end
      end
    end

    // Data channel
    while (data_urgent.size() != 0 && data_urgent[0].due < next) void'(data_urgent.pop_front());
    if (host_data_credits > 0) begin
      int         pick;
      bit         sent;
      data_item_t item;
      sent = 1'b0;
      pick = earliest_data(next);
      if (data_urgent.size() != 0 && data_urgent[0].due == next && !rsp_error) begin
        item = data_urgent.pop_front();
        sent = 1'b1;
      end else if (pick >= 0) begin
        item = data_list[pick];
        data_list.delete(pick);
        sent = 1'b1;
        if (mode == ModeRandom && chance(3) && next - last_error_cyc > 4) begin
          data_urgent.push_front('{due: next + 1, data: item.data, error: 1'b1,
                                 error_kind: ProtoDataTwice});
        end
      end else if (rsp_sent && !rsp_error && rsp_item.real_go && mode == ModeRandom && chance(
              10
          ) && next - last_error_cyc > 4) begin
        int           t;
        cqid_fields_t fields;
        fields = cqid_fields_t'(rsp_item.rsp.cqid);
        t      = int'(fields.index);
        if (!tm[t].expects_data) begin
          item.due        = next;
          item.data.cqid  = rsp_item.rsp.cqid;
          item.data.data  = random_line();
          item.error      = 1'b1;
          item.error_kind = ProtoDataNoData;
          sent            = 1'b1;
        end
      end else if (!rsp_error && generate_new && mode == ModeRandom && chance(
              1
          ) && next - last_error_cyc > 4) begin
        cqid_fields_t idle;
        idle.kind       = CqidEvict;
        idle.index      = (CqidWidth - 1)'($urandom_range(NumEvictEntries - 1));
        item.due        = next;
        item.data.cqid  = cqid_t'(idle);
        item.data.data  = random_line();
        item.error      = 1'b1;
        item.error_kind = ProtoDataIdle;
        sent            = 1'b1;
      end
      if (sent) begin
        host_data_credits--;
        h2d_data_valid <= 1'b1;
        h2d_data       <= item.data;
        data_lines++;
        if (item.error) begin
          proto_exp.push_back('{kind: item.error_kind, cqid: item.data.cqid, cyc: next});
          errors_injected++;
          last_error_cyc = next;
        end
      end
    end

    if (mode == ModeBurst) burst_drive(next);

    // D2H Req credits, with starvation windows in random mode
    if (mode == ModeRandom && $urandom_range(1999) == 0) begin
      starve_until = cyc + 100;
    end
    d2h_req_credit_return <= 1'b0;
    if (d2h_owed > 0 && cyc >= starve_until) begin
      d2h_owed--;
      d2h_req_credit_return <= 1'b1;
    end
  endtask

  // Errors on idle trackers and entries, on one or both channels a cycle
  task automatic burst_note(proto_err_e kind, cqid_t cqid);
    if (burst_sent == 0) begin
      burst_first.valid = 1'b1;
      burst_first.kind  = kind;
      burst_first.cqid  = cqid;
    end
    burst_sent++;
  endtask

  task automatic burst_drive(longint next);
    burst_e pick;
    if (burst_plan.size() == 0) return;
    pick = burst_plan.pop_front();
    if (pick inside {BurstRsp, BurstPair}) begin
      cqid_fields_t idle;
      h2d_rsp_t     rsp;
      if (host_rsp_credits == 0) fail("burst: no H2D Rsp credit");
      idle.kind  = chance(50) ? CqidEvict : CqidTracker;
      idle.index = idle.kind == CqidEvict ? (CqidWidth - 1)'($urandom_range(NumEvictEntries - 1))
          : (CqidWidth - 1)'($urandom_range(NumTrackers + 100));
      rsp = make_rsp(chance(50) ? H2dGo : H2dWritePull, GoI, cqid_t'(idle));
      host_rsp_credits--;
      h2d_rsp_valid <= 1'b1;
      h2d_rsp       <= rsp;
      burst_note(rsp.opcode == H2dWritePull ? ProtoPullIdle : ProtoGoIdle, rsp.cqid);
    end
    if (pick inside {BurstData, BurstPair}) begin
      cqid_fields_t idle;
      h2d_data_t    data;
      if (host_data_credits == 0) fail("burst: no H2D Data credit");
      idle.kind  = chance(50) ? CqidEvict : CqidTracker;
      idle.index = idle.kind == CqidEvict ? (CqidWidth - 1)'($urandom_range(NumEvictEntries - 1))
          : (CqidWidth - 1)'($urandom_range(NumTrackers + 100));
      data.cqid = cqid_t'(idle);
      data.data = random_line();
      host_data_credits--;
      h2d_data_valid <= 1'b1;
      h2d_data       <= data;
      burst_note(ProtoDataIdle, data.cqid);
    end
  endtask

  // ===========================================================================
  // Eviction stand-in: pulls and eviction requests
  // ===========================================================================
  task automatic evict_drive();
    if (h2drx_evict_rsp.valid) begin
      if (!h2drx_evict_rsp.to_tracker) fail("eviction response for an idle entry");
      if (h2drx_evict_rsp.opcode != H2dGo) begin
        int t;
        t = int'(h2drx_evict_rsp.trk);
        if (!tm[t].live || !kind_write(tm[t].kind)) fail("pull for a tracker that is not a write");
        pull_queue.push_back(t);
        pull_due.push_back(cyc + (mode == ModeRandom ? longint'($urandom_range(1, 8)) : 1));
      end
    end
    evict_mshr_pull_done <= '0;
    if (pull_queue.size() != 0 && pull_due[0] <= cyc + 1) begin
      evict_mshr_pull_done.valid <= 1'b1;
      evict_mshr_pull_done.trk   <= trk_idx_t'(pull_queue.pop_front());
      void'(pull_due.pop_front());
    end
    if (evict_d2h_req_valid && d2h_evict_req_ready) begin
      evict_d2h_req_valid <= 1'b0;
      evict_sent++;
    end else if (!evict_d2h_req_valid && mode == ModeRandom && chance(2)) begin
      cqid_fields_t fields;
      fields.kind  = CqidEvict;
      fields.index = (CqidWidth - 1)'($urandom_range(NumEvictEntries - 1));
      evict_d2h_req_valid  <= 1'b1;
      evict_d2h_req.opcode <= D2hDirtyEvict;
      evict_d2h_req.cqid   <= cqid_t'(fields);
      evict_d2h_req.addr   <= line_addr_t'({$urandom, $urandom});
    end
  endtask
  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  int replay_release_now[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NumBanks; b++) begin
        i_req[b]               <= -1;
        t1_req[b]              <= -1;
        t2_req[b]              <= -1;
        i_snoop[b]             <= 1'b0;
        t1_snoop[b]            <= 1'b0;
        t2_snoop[b]            <= 1'b0;
        tag_outcome_t3[b]      <= '0;
        arb_mshr_fill_grant[b] <= 1'b0;
      end
      h2d_rsp_valid         <= 1'b0;
      h2d_data_valid        <= 1'b0;
      d2h_req_credit_return <= 1'b0;
      evict_mshr_pull_done  <= '0;
      evict_d2h_req_valid   <= 1'b0;
      d2h_rr_next = 0;
      for (int p = 0; p < NumPorts; p++) begin
        port_mshr_cpl_credit[p] <= '0;
        port_mshr_back[p]       <= '0;
        credit_count[p]         = 0;
        credit_reserve[p]       = 1'b0;
        credit_slot[p]          = 0;
        credit_general_used[p]  = 1'b0;
        credit_reserve_used[p]  = 1'b0;
      end
    end else begin
      replay_release_now = pending_replay_release;
      pending_replay_release.delete();
      for (int b = 0; b < NumBanks; b++) begin
        tag_outcome_t3[b] <= '0;
      end

      // Events that take effect before this cycle's lookups
      monitor_flush_done();
      for (int b = 0; b < NumBanks; b++) begin
        check_t2(b);
      end

      // Events decided in this cycle
      apply_replay_releases(replay_release_now);
      monitor_grants();
      monitor_receive();
      monitor_f2();
      monitor_cpl();
      monitor_settle();
      monitor_wake();
      monitor_merge_wake();
      monitor_credit();
      monitor_release();
      monitor_cancel();
      monitor_proto();
      monitor_d2h_pick();
      monitor_d2h();
      host_drive();
      evict_drive();

      // Pipeline and stand-in randomness for the next cycle
      for (int b = 0; b < NumBanks; b++) begin
        t2_req[b]        <= t1_req[b];
        t1_req[b]        <= i_req[b];
        t2_snoop[b]      <= t1_snoop[b];
        t1_snoop[b]      <= i_snoop[b];
        t2_snoop_addr[b] <= t1_snoop_addr[b];
        t1_snoop_addr[b] <= i_snoop_addr[b];
      end
      issue_ops();
      credit_drive();
      grant_roll <= chance(grant_percent);
      for (int p = 0; p < NumPorts; p++) begin
        port_mshr_back[p] <= back_next[p];
      end
    end
  end

  // Fill grants follow the request in the same cycle
  logic grant_roll;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      arb_mshr_fill_grant[b] = mshr_arb_fill_req[b] && grant_roll;
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  function automatic bit quiet();
    for (int id = 0; id < NumReqs; id++) begin
      if (reqs[id].state != ReqFree) return 1'b0;
    end
    for (int t = 0; t < NumTrackers; t++) begin
      if (tm[t].live) return 1'b0;
    end
    return rsp_list.size() == 0 && data_list.size() == 0 && credit_list.size() == 0 &&
           release_exp.size() == 0 && wake_exp.size() == 0 && proto_exp.size() == 0 &&
           mwake_exp.size() == 0 &&
           pull_queue.size() == 0 && !evict_d2h_req_valid;
  endfunction

  task automatic model_reset();
    for (int id = 0; id < NumReqs; id++) begin
      reqs[id].state = ReqFree;
    end
    for (int t = 0; t < NumTrackers; t++) begin
      tm[t] = blank_trk();
    end
    for (int b = 0; b < NumBanks; b++) begin
      order_queue[b].delete();
      fill_queue[b].delete();
      fill_gone[b].delete();
    end
    for (int p = 0; p < NumPartitions; p++) begin
      credit_taken[p] = 0;
      credit_back[p]  = 0;
    end
    flush_queue.delete();
    credit_list.delete();
    wake_exp.delete();
    release_exp.delete();
    grant_exp.delete();
    cancel_exp.delete();
    mwake_exp.delete();
    pending_replay_release.delete();
    rsp_list.delete();
    data_list.delete();
    rsp_urgent.delete();
    data_urgent.delete();
    proto_exp.delete();
    pull_queue.delete();
    pull_due.delete();
    host_rsp_credits  = 0;
    host_data_credits = 0;
    d2h_owed          = 64;
    starve_until      = 0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic drain(string phase);
    longint start;
    generate_new = 1'b0;
    start        = cyc;
    while (!quiet()) begin
      @(posedge clk);
      if (cyc - start > 20000) begin
        fail($sformatf("%s did not drain: requests or trackers still live", phase));
      end
    end
    repeat (8) @(posedge clk);
    for (int t = 0; t < NumTrackers; t++) begin
      if (mshr_csr_trk_live[t]) fail($sformatf("%s: tracker %0d still live after drain", phase, t));
    end
    for (int p = 0; p < NumPartitions; p++) begin
      if (credit_taken[p] != credit_back[p]) begin
        fail($sformatf(
             "%s: partition %0d took %0d credits, got %0d back",
             phase,
             p,
             credit_taken[p],
             credit_back[p]
             ));
      end
    end
    $display("tb_mshr: %s drained at cycle %0d, %0d requests done, %0d checks", phase, cyc,
             reqs_done, checks);
  endtask

  initial begin
    int unsigned seed;
    longint      window_start;
    longint      window_lines;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cyc   = 0;
    mode  = ModeIdle;
    generate_new   = 1'b0;
    grant_percent  = 75;
    ready_percent  = 85;
    new_percent    = 30;
    last_error_cyc = 0;
    fill_cpl_cyc   = -1;
    for (int k = 0; k < NumCov; k++) begin
      cov[k] = 0;
    end
    for (int b = 0; b < NumBanks; b++) begin
      for (int l = 0; l < LinesPerBank; l++) begin
        line_addr[b][l] = line_addr_t'({$urandom, $urandom});
        line_addr[b][l][BankWidth-1:0] = BankWidth'(b);
        line_addr[b][l][BankWidth+:SetWidth] = SetWidth'(l);
      end
    end
    model_reset();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n        = 1'b1;

    // Random traffic: every kind, GO and data in either order, injected errors
    mode         = ModeRandom;
    generate_new = 1'b1;
    repeat (30000) @(posedge clk);
    drain("random");
    if (errors_seen == 0 || errors_seen != errors_injected) begin
      fail($sformatf("protocol errors: %0d injected, %0d reported", errors_injected, errors_seen));
    end

    // Tracker loop with a fixed 144-cycle host, one request at a time
    mode          = ModeLoop;
    grant_percent = 100;
    ready_percent = 100;
    for (int k = 0; k < 8; k++) begin
      int id;
      id = find_free_req();
      new_request(id, k % NumBanks, TrkRdShared, OpRead, 1'b0);
      reqs[id].addr = line_addr[k%NumBanks][k%LinesPerBank];
      drain("loop");
    end
    $display("tb_mshr: tracker loop %0d cycles worst, budget %0d", loop_max, LoopBudget);

    // Streaming reads with the same host
    mode         = ModeStream;
    new_percent  = 100;
    loop_max     = 0;
    loop_count   = 0;
    loop_sum     = 0;
    generate_new = 1'b1;
    repeat (1500) @(posedge clk);
    window_start = cyc;
    window_lines = data_lines;
    repeat (3000) @(posedge clk);
    window_lines = data_lines - window_lines;
    drain("stream");
    $display(
        "tb_mshr: streaming %0d lines in %0d cycles (%0.3f per cycle), loop %0d worst %0.1f mean",
        window_lines, cyc - window_start - (cyc - window_start - 3000),
        real'(window_lines) / 3000.0, loop_max, real'(loop_sum) / real'(loop_count));
    if (NumTrackers == MaxTrackers && real'(window_lines) / 3000.0 < 0.8) begin
      fail("streaming below 0.8 lines per cycle");
    end

    // Every tracker must be reachable from one bank: with all trackers idle,
    // as many bank 0 reads as there are trackers are all allocated before
    // the first GO, although the other banks hold offers they never use
    mode          = ModeSkew;
    new_percent   = 100;
    skew_left     = int'(NumTrackers);
    first_go_cyc  = -1;
    generate_new  = 1'b1;
    while (skew_left > 0 || first_go_cyc < 0) begin
      @(posedge clk);
      if (h2drx_mshr_go.valid && first_go_cyc < 0) first_go_cyc = cyc;
    end
    drain("skew");
    if (skew_last_alloc >= first_go_cyc) begin
      fail($sformatf(
           "bank 0 reads: last allocation at %0d, first GO at %0d", skew_last_alloc, first_go_cyc));
    end

    // Reset in mid-traffic, then traffic from the first cycle after reset
    mode          = ModeRandom;
    grant_percent = 75;
    ready_percent = 85;
    new_percent   = 30;
    generate_new  = 1'b1;
    repeat (3000) @(posedge clk);
    apply_reset(3);
    generate_new = 1'b1;
    repeat (8000) @(posedge clk);
    drain("after reset");
    if (evict_seen != evict_sent && evict_seen + 1 != evict_sent) fail("eviction requests lost");

    // Protocol error bursts on an idle block: a pair of errors every cycle
    // behind a waiting one, then a random mix. Each burst must be reported
    // in full, at one error a cycle once the host stops.
    mode = ModeBurst;
    for (int k = 0; k < 12; k++) begin
      int     length;
      longint left;
      longint limit;
      length = k == 11 ? 200 : int'($urandom_range(4, 24));
      burst_plan.delete();
      burst_plan.push_back(k % 3 == 0 ? BurstPair : k % 3 == 1 ? BurstRsp : BurstData);
      for (int c = 1; c < length; c++) begin
        int roll;
        roll = int'($urandom_range(99));
        if (c < 4 || k == 11 || roll < 70) burst_plan.push_back(BurstPair);
        else if (roll < 80) burst_plan.push_back(BurstRsp);
        else if (roll < 90) burst_plan.push_back(BurstData);
        else burst_plan.push_back(BurstNone);
      end
      burst_sent = 0;
      burst_seen = 0;
      while (burst_plan.size() != 0) @(posedge clk);
      left  = burst_sent - burst_seen;
      limit = cyc + left + 8;
      while (burst_seen != burst_sent && cyc < limit) @(posedge clk);
      checks++;
      if (burst_seen != burst_sent) begin
        fail($sformatf(
             "burst %0d: %0d of %0d protocol errors left after %0d cycles",
             k,
             burst_sent - burst_seen,
             burst_sent,
             left + 8
             ));
      end
      repeat (16) @(posedge clk);
      checks++;
      if (burst_seen != burst_sent) begin
        fail($sformatf(
             "burst %0d: %0d protocol errors sent, %0d reported", k, burst_sent, burst_seen));
      end
      $display("tb_mshr: burst %0d of %0d cycles, %0d errors sent and %0d reported", k, length,
               burst_sent, burst_seen);
    end
    mode = ModeIdle;

    for (int k = 0; k < NumCov; k++) begin
      cov_e which;
      which = cov_e'(k);
      $display("tb_mshr: path %-20s %0d", which.name(), cov[k]);
      if (cov[k] == 0) fail($sformatf("path %s never exercised", which.name()));
    end
    $display("tb_mshr: %0d requests, %0d checks, %0d protocol errors injected and reported",
             reqs_done, checks, errors_seen);
    $display("TEST PASSED mshr");
    $finish;
  end
endmodule
