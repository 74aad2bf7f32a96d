// -----------------------------------------------------------------------------
// dh_pkg.sv : shared parameters, host messages and unit interfaces
// -----------------------------------------------------------------------------
package dh_pkg;

  // Every unit reads only some of the shared constants, so a unit build sees
  // the rest unused
  /* verilator lint_off UNUSEDPARAM */

  // ===========================================================================
  // Fixed sizes
  // ===========================================================================
  localparam int unsigned PaddrWidth = 52;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = PaddrWidth - LineOffsetWidth;
  localparam int unsigned LineWidth = 512;
  localparam int unsigned EccWidth = 64;
  localparam int unsigned CodedLineWidth = LineWidth + EccWidth;
  localparam int unsigned NumWays = 8;
  localparam int unsigned WayWidth = $clog2(NumWays);
  localparam int unsigned NumWayGroups = 2;
  localparam int unsigned WaysPerGroup = NumWays / NumWayGroups;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankWidth = $clog2(NumBanks);
  localparam int unsigned NumEvictEntries = 16;
  localparam int unsigned EvictIdxWidth = $clog2(NumEvictEntries);
  localparam int unsigned NumPullSlots = 32;
  localparam int unsigned PullIdxWidth = $clog2(NumPullSlots);
  localparam int unsigned SnoopQueueDepth = 16;
  localparam int unsigned SnoopIdxWidth = $clog2(SnoopQueueDepth);
  localparam int unsigned PortOutstanding = 32;
  localparam int unsigned PortSlotWidth = $clog2(PortOutstanding);
  localparam int unsigned PortReturnSlots = 4;
  localparam int unsigned AxiIdWidth = 8;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned HostIdWidth = 12;
  localparam int unsigned CqidWidth = 12;
  localparam int unsigned H2dRspCredits = 4;
  localparam int unsigned H2dDataCredits = 4;
  localparam int unsigned CounterWidth = 48;

  // ===========================================================================
  // Top-level parameter ranges
  // ===========================================================================
  localparam int unsigned MaxPorts = 8;
  localparam int unsigned MinPorts = 2;
  localparam int unsigned PortIdxWidth = $clog2(MaxPorts);
  localparam int unsigned MaxTrackers = 128;
  localparam int unsigned MinTrackers = 32;
  localparam int unsigned TrkIdxWidth = $clog2(MaxTrackers);
  localparam int unsigned MaxCapacityKib = 256;
  localparam int unsigned MinCapacityKib = 32;
  localparam int unsigned MaxPartitions = 8;
  localparam int unsigned PartIdxWidth = $clog2(MaxPartitions);
  localparam int unsigned MaxSetWidth = 7;

  localparam int unsigned DefaultPorts = 8;
  localparam int unsigned DefaultTrackers = 128;
  localparam int unsigned DefaultCapacityKib = 128;
  localparam int unsigned DefaultPartitions = 8;

  // Sets per bank for a capacity in KiB
  function automatic int unsigned sets_per_bank(int unsigned capacity_kib);
    return (capacity_kib * 1024) / (LineBytes * NumWays * NumBanks);
  endfunction

  // ===========================================================================
  // Basic types
  // ===========================================================================
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [LineWidth-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_strb_t;
  typedef logic [TrkIdxWidth-1:0] trk_idx_t;
  typedef logic [EvictIdxWidth-1:0] evict_idx_t;
  typedef logic [PullIdxWidth-1:0] pull_idx_t;
  typedef logic [SnoopIdxWidth-1:0] snoop_idx_t;
  typedef logic [PortIdxWidth-1:0] port_idx_t;
  typedef logic [PortSlotWidth-1:0] port_slot_t;
  typedef logic [PartIdxWidth-1:0] part_idx_t;
  typedef logic [WayWidth-1:0] way_idx_t;
  typedef logic [NumWays-1:0] way_mask_t;
  typedef logic [MaxSetWidth-1:0] set_idx_t;
  typedef logic [HostIdWidth-1:0] host_id_t;
  typedef logic [CqidWidth-1:0] cqid_t;
  typedef logic [AxiIdWidth-1:0] axi_id_t;

  // ===========================================================================
  // Cache state
  // ===========================================================================
  typedef enum logic [1:0] {
    MesiI = 2'd0,
    MesiS = 2'd1,
    MesiE = 2'd2,
    MesiM = 2'd3
  } mesi_e;

  // ===========================================================================
  // Host channel messages (the block's own enumerations)
  // ===========================================================================
  typedef enum logic [3:0] {
    D2hRdCurr       = 4'd0,
    D2hRdShared     = 4'd1,
    D2hRdOwn        = 4'd2,
    D2hRdAny        = 4'd3,
    D2hRdOwnNoData  = 4'd4,
    D2hItoMWr       = 4'd5,
    D2hWrCur        = 4'd6,
    D2hWrInv        = 4'd7,
    D2hClFlush      = 4'd8,
    D2hCleanEvict   = 4'd9,
    D2hDirtyEvict   = 4'd10,
    D2hCacheFlushed = 4'd11
  } d2h_req_opcode_e;

  typedef enum logic [1:0] {
    SnpData = 2'd0,
    SnpInv  = 2'd1,
    SnpCur  = 2'd2
  } h2d_snp_opcode_e;

  typedef enum logic [1:0] {
    H2dGo          = 2'd0,
    H2dWritePull   = 2'd1,
    H2dGoWritePull = 2'd2
  } h2d_rsp_opcode_e;

  typedef enum logic [2:0] {
    GoI   = 3'd0,
    GoS   = 3'd1,
    GoE   = 3'd2,
    GoM   = 3'd3,
    GoErr = 3'd4
  } go_state_e;

  // A cqid names a tracker (kind 0) or an eviction entry (kind 1)
  typedef enum logic {
    CqidTracker = 1'b0,
    CqidEvict   = 1'b1
  } cqid_kind_e;

  typedef struct packed {
    cqid_kind_e              kind;
    logic [CqidWidth-2:0]    index;
  } cqid_fields_t;

  // D2H Req
  typedef struct packed {
    d2h_req_opcode_e opcode;
    cqid_t           cqid;
    line_addr_t      addr;
  } d2h_req_t;

  // D2H Rsp: snoop outcome as prior state, final state, forwarded data
  typedef struct packed {
    host_id_t uqid;
    mesi_e    prior_state;
    mesi_e    final_state;
    logic     fwd_data;
  } d2h_rsp_t;

  // D2H Data: write-back, pull data or snoop data
  typedef struct packed {
    host_id_t   uqid;
    line_data_t data;
    line_strb_t byte_en;
    logic       stale;
  } d2h_data_t;

  // H2D Req
  typedef struct packed {
    h2d_snp_opcode_e opcode;
    host_id_t        uqid;
    line_addr_t      addr;
  } h2d_req_t;

  // H2D Rsp
  typedef struct packed {
    h2d_rsp_opcode_e opcode;
    go_state_e       state;
    cqid_t           cqid;
    host_id_t        uqid;
  } h2d_rsp_t;

  // H2D Data
  typedef struct packed {
    cqid_t      cqid;
    line_data_t data;
  } h2d_data_t;

  // ===========================================================================
  // AXI5 engine port
  // ===========================================================================
  typedef enum logic [1:0] {
    AxiBurstFixed = 2'd0,
    AxiBurstIncr  = 2'd1,
    AxiBurstWrap  = 2'd2
  } axi_burst_e;

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'd0,
    AxiRespExOkay = 2'd1,
    AxiRespSlvErr = 2'd2,
    AxiRespDecErr = 2'd3
  } axi_resp_e;

  typedef struct packed {
    axi_id_t                id;
    logic [PaddrWidth-1:0]  addr;
    logic [7:0]             len;
    logic [2:0]             size;
    axi_burst_e             burst;
    logic                   lock;
    logic [3:0]             cache;
    logic [2:0]             prot;
    logic [5:0]             atop;
  } axi_aw_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t                id;
    logic [PaddrWidth-1:0]  addr;
    logic [7:0]             len;
    logic [2:0]             size;
    axi_burst_e             burst;
    logic                   lock;
    logic [3:0]             cache;
    logic [2:0]             prot;
  } axi_ar_t;

  typedef struct packed {
    axi_id_t                 id;
    logic [AxiDataWidth-1:0] data;
    axi_resp_e               resp;
    logic                    last;
  } axi_r_t;

  // ===========================================================================
  // Atomics
  // ===========================================================================
  typedef enum logic [1:0] {
    AmoStore   = 2'd0,
    AmoLoad    = 2'd1,
    AmoSwap    = 2'd2,
    AmoCompare = 2'd3
  } amo_kind_e;

  typedef enum logic [2:0] {
    AmoAdd  = 3'd0,
    AmoClr  = 3'd1,
    AmoEor  = 3'd2,
    AmoSet  = 3'd3,
    AmoSmax = 3'd4,
    AmoSmin = 3'd5,
    AmoUmax = 3'd6,
    AmoUmin = 3'd7
  } amo_func_e;

  // size is log2 of the outbound operand bytes (AtomicCompare carries
  // compare and swap values, so its size is twice the inbound size)
  typedef struct packed {
    amo_kind_e  kind;
    amo_func_e  func;
    logic       big_endian;
    logic [2:0] size;
    logic [5:0] offset;
  } amo_op_t;

  // ===========================================================================
  // Lookup-lane operations
  // ===========================================================================
  typedef enum logic [1:0] {
    SrcPort  = 2'd0,
    SrcSnoop = 2'd1,
    SrcFlush = 2'd2
  } op_src_e;

  typedef enum logic [3:0] {
    OpRead       = 4'd0,
    OpWrite      = 4'd1,
    OpAtomic     = 4'd2,
    OpSnoop      = 4'd3,
    OpFlushWay   = 4'd4,
    OpFlushAddr  = 4'd5,
    OpCacheFlush = 4'd6,
    OpClFlush    = 4'd7
  } op_kind_e;

  // Engine line request, presented by a port and held until accepted or
  // withdrawn for a replay. replay marks an operation performed for tracker
  // trk (no credit taken), and urgent a replay that a parked snoop waits for.
  // credit_wait describes the port rather than the request and holds with or
  // without valid: another request that needs a credit could be presented.
  typedef struct packed {
    op_kind_e   kind;
    line_addr_t addr;
    logic       alloc;
    logic       full;
    amo_op_t    amo;
    port_slot_t slot;
    logic       replay;
    logic       urgent;
    trk_idx_t   trk;
    logic       both_groups;
    logic       credit_wait;
  } port_req_t;

  // Operation in the bank pipeline, I to T2
  typedef struct packed {
    logic            valid;
    op_src_e         src;
    op_kind_e        kind;
    line_addr_t      addr;
    port_idx_t       port;
    port_slot_t      slot;
    part_idx_t       part;
    logic            alloc;
    logic            full;
    amo_op_t         amo;
    logic            replay;
    trk_idx_t        trk;
    logic            credit;
    logic [NumWayGroups-1:0] groups;
    h2d_snp_opcode_e snp_opcode;
    host_id_t        uqid;
    snoop_idx_t      snp_idx;
    set_idx_t        flush_set;
    way_idx_t        flush_way;
  } pipe_op_t;

  // T2 outcome, reported to the requester
  typedef enum logic [3:0] {
    OutDone      = 4'd0,
    OutOwned     = 4'd1,
    OutParkTrk   = 4'd2,
    OutParkEvict = 4'd3,
    OutParkFlush = 4'd4,
    OutParkSet   = 4'd6,
    OutRetry     = 4'd7,
    OutSnoopDone = 4'd8,
    OutError     = 4'd9
  } outcome_e;

  typedef struct packed {
    logic       valid;
    op_src_e    src;
    op_kind_e   kind;
    outcome_e   outcome;
    port_idx_t  port;
    port_slot_t slot;
    part_idx_t  part;
    line_addr_t addr;
    trk_idx_t   trk;
    evict_idx_t evict;
    logic       credit_return;
    logic       hit;
    logic       miss;
    logic       retry_both_groups;
    snoop_idx_t snp_idx;
    host_id_t   uqid;
    mesi_e      prior_state;
    mesi_e      final_state;
    logic       fwd_data;
  } outcome_t;

  // ===========================================================================
  // Tracker and eviction searches, allocation offers
  // ===========================================================================
  typedef enum logic [3:0] {
    TrkRdShared    = 4'd0,
    TrkRdAny       = 4'd1,
    TrkRdCurr      = 4'd2,
    TrkRdOwn       = 4'd3,
    TrkRdOwnNoData = 4'd4,
    TrkItoMWr      = 4'd5,
    TrkWrCur       = 4'd6,
    TrkWrInv       = 4'd7,
    TrkClFlush     = 4'd8,
    TrkCacheFlush  = 4'd9
  } trk_kind_e;

  // Tracker search result at T2, including the allocations and releases
  // made by operations ahead
  typedef struct packed {
    logic      hit;
    trk_idx_t  trk;
    trk_kind_e kind;
    logic      go_seen;
    go_state_e go_state;
    logic      accepts_merge;
  } trk_lookup_t;

  typedef struct packed {
    logic     valid;
    trk_idx_t trk;
  } trk_offer_t;

  // Tracker allocation at T2
  typedef struct packed {
    logic       valid;
    trk_idx_t   trk;
    trk_kind_e  kind;
    line_addr_t addr;
    way_idx_t   way;
    logic       cacheable;
    logic       upgrade;
    op_kind_e   primary_kind;
    port_idx_t  port;
    port_slot_t slot;
    part_idx_t  part;
    pull_idx_t  pull;
    logic       pull_valid;
  } trk_alloc_t;

  typedef struct packed {
    logic       hit;
    evict_idx_t evict;
    logic       go_seen;
    mesi_e      state;
    logic       fwd_done;
  } evict_lookup_t;

  typedef struct packed {
    logic       valid;
    evict_idx_t evict;
    logic [MaxPartitions-1:0] part_ok;
  } evict_offer_t;

  typedef struct packed {
    logic      valid;
    pull_idx_t pull;
    logic [MaxPartitions-1:0] part_ok;
  } pull_offer_t;

  // Two offers per bank, candidate 0 first
  typedef struct packed {trk_offer_t [1:0] cand;} trk_offer2_t;
  typedef struct packed {evict_offer_t [1:0] cand;} evict_offer2_t;
  typedef struct packed {pull_offer_t [1:0] cand;} pull_offer2_t;

  // Victim moved into an eviction entry at T2; its data follows from D3
  typedef struct packed {
    logic       valid;
    evict_idx_t evict;
    line_addr_t addr;
    mesi_e      state;
    part_idx_t  part;
    logic       flush;
  } evict_alloc_t;

  // Snoop that found an eviction entry before its GO
  typedef struct packed {
    logic       valid;
    evict_idx_t evict;
    host_id_t   uqid;
    logic       fwd;
    logic       invalidate;
    logic       shared;
  } evict_snoop_t;

  // ===========================================================================
  // Data pipeline
  // ===========================================================================
  typedef enum logic [3:0] {
    DataNone      = 4'd0,
    DataReadPort  = 4'd1,
    DataWriteFull = 4'd2,
    DataWriteRmw  = 4'd3,
    DataAtomic    = 4'd4,
    DataVictim    = 4'd5,
    DataSnoop     = 4'd6,
    DataPull      = 4'd7
  } data_kind_e;

  // T2 access to a bank's data RAM
  typedef struct packed {
    logic       valid;
    data_kind_e kind;
    set_idx_t   set;
    way_idx_t   way;
    line_addr_t addr;
    port_idx_t  port;
    port_slot_t slot;
    part_idx_t  part;
    amo_op_t    amo;
    evict_idx_t evict;
    host_id_t   uqid;
    pull_idx_t  pull;
    logic       victim;
    evict_idx_t victim_evict;
  } data_op_t;

  // Line leaving D3 for the eviction and pull storage
  typedef enum logic [1:0] {
    EvictLineVictim = 2'd0,
    EvictLineSnoop  = 2'd1,
    EvictLinePull   = 2'd2
  } evict_line_kind_e;

  typedef struct packed {
    logic             valid;
    evict_line_kind_e kind;
    evict_idx_t       evict;
    pull_idx_t        pull;
    host_id_t         uqid;
  } evict_line_t;

  // Fill lane write at F2
  typedef struct packed {
    logic     valid;
    set_idx_t set;
    way_idx_t way;
  } fill_write_t;

  // Completion to a port: read line, atomic result or write response
  typedef struct packed {
    logic       valid;
    port_idx_t  port;
    port_slot_t slot;
    axi_resp_e  resp;
    logic       has_data;
  } port_cpl_t;

  // Return slot credits from a port to dh_mshr. A general credit lets one
  // completion of the port take a slot, and the reserve credit only the
  // completion of the entry in reserve_slot. A recall takes back one unused
  // credit of its kind and is lost when that credit is used in the same cycle.
  localparam int unsigned CplCreditMax = PortReturnSlots - 1;
  localparam int unsigned CplCreditWidth = $clog2(CplCreditMax + 1);

  typedef logic [CplCreditWidth-1:0] cpl_credit_count_t;

  typedef struct packed {
    logic       grant;
    logic       recall;
    logic       reserve_grant;
    logic       reserve_recall;
    port_slot_t reserve_slot;
  } port_credit_t;

  // Fill lane state update at F2. A settled tracker only clears the pending
  // bit (pending_only) and leaves the state its replays wrote. kept turns a
  // pending way into one kept for the read that allocated it.
  typedef struct packed {
    logic     valid;
    set_idx_t set;
    way_idx_t way;
    mesi_e    state;
    logic     keep;
    logic     kept;
    logic     pending_only;
  } fill_state_t;

  // Report of each port to dh_tag, from flops: the port's oldest line owed on
  // R that needs a slot (valid, table entry slot), whether that line still
  // waits for its data, and whether the port's R channel has held a line
  // without a handshake in each of the last RHeldCycles cycles.
  localparam int unsigned RHeldCycles = 1024;

  typedef struct packed {
    logic       valid;
    port_slot_t slot;
    logic       wait_data;
    logic       r_held;
  } port_head_t;

  // Address release broadcast
  typedef struct packed {
    logic       valid;
    trk_idx_t   trk;
    line_addr_t addr;
  } trk_release_t;

  typedef struct packed {
    logic       valid;
    evict_idx_t evict;
  } evict_release_t;

  // Tracker filled: its primary is re-presented by the owning port
  typedef struct packed {
    logic       valid;
    port_idx_t  port;
    port_slot_t slot;
    trk_idx_t   trk;
    logic       retry;
    logic       urgent;
  } trk_wake_t;

  // Tracker credit return to a partition
  typedef struct packed {
    logic      valid;
    part_idx_t part;
  } credit_return_t;

  // ===========================================================================
  // Host receive to trackers and eviction entries
  // ===========================================================================
  typedef struct packed {
    logic      valid;
    trk_idx_t  trk;
    go_state_e state;
  } trk_go_t;

  typedef struct packed {
    logic     valid;
    trk_idx_t trk;
  } trk_data_t;

  typedef struct packed {
    logic            valid;
    h2d_rsp_opcode_e opcode;
    go_state_e       state;
    logic            to_tracker;
    trk_idx_t        trk;
    evict_idx_t      evict;
    host_id_t        uqid;
  } evict_rsp_t;

  // go_err: the GO recorded is GO-Err, which ends the request
  typedef struct packed {
    logic      live;
    trk_kind_e kind;
    logic      go_seen;
    logic      go_err;
    logic      data_seen;
    logic      pulled;
  } trk_status_t;

  typedef struct packed {
    logic  live;
    logic  go_seen;
    logic  go_err;
    logic  pulled;
    logic  dirty;
  } evict_status_t;

  typedef struct packed {
    logic     valid;
    trk_idx_t trk;
  } pull_done_t;

  // ===========================================================================
  // Secondary merges
  // ===========================================================================
  // Request of port `port` merged into live tracker trk at T2
  typedef struct packed {
    logic      valid;
    trk_idx_t  trk;
    port_idx_t port;
  } trk_merge_t;

  // Replay of the tracker's own primary or merged request, and whether it is
  // the last one that needs the line kept pending
  typedef struct packed {
    logic own;
    logic last;
  } trk_member_t;

  // Merged requests of trk sent to the lookup lane, or back to their ports
  typedef struct packed {
    logic                valid;
    trk_idx_t            trk;
    logic [MaxPorts-1:0] ports;
    logic                retry;
  } merge_wake_t;

  // Woken read without a return slot, gone back to its port as a new request
  typedef struct packed {
    logic     valid;
    trk_idx_t trk;
  } merge_back_t;

  // ===========================================================================
  // Errors, events and configuration
  // ===========================================================================
  typedef enum logic [2:0] {
    ProtoGoIdle      = 3'd0,
    ProtoGoTwice     = 3'd1,
    ProtoGoState     = 3'd2,
    ProtoDataIdle    = 3'd3,
    ProtoDataNoData  = 3'd4,
    ProtoPullRead    = 3'd5,
    ProtoPullIdle    = 3'd6,
    ProtoDataTwice   = 3'd7
  } proto_err_e;

  typedef struct packed {
    logic       valid;
    proto_err_e kind;
    cqid_t      cqid;
  } proto_err_t;

  typedef struct packed {
    logic       ce;
    logic       ue;
    line_addr_t addr;
  } ecc_event_t;

  typedef struct packed {
    logic      hit;
    logic      miss;
    logic      snoop;
    logic      evict;
    part_idx_t part;
    part_idx_t owner_part;
  } perf_event_t;

  typedef struct packed {
    way_mask_t  way_mask;
    logic [7:0] trk_reserve;
    logic [7:0] trk_pool_cap;
    logic [4:0] evict_reserve;
    logic [5:0] pull_reserve;
    logic       read_any;
    logic       write_cur;
    logic       no_alloc;
  } part_cfg_t;

  typedef enum logic [1:0] {
    FlushNone      = 2'd0,
    FlushAddr      = 2'd1,
    FlushPartition = 2'd2,
    FlushAll       = 2'd3
  } flush_cmd_e;

  /* verilator lint_on UNUSEDPARAM */

  // Snoop parks at T3. A park on tracker trk makes the replay of that tracker
  // urgent.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic snoop_parks(outcome_t outcome);
    return outcome.valid && (outcome.src == SrcSnoop) && (outcome.outcome == OutParkTrk);
  endfunction

  function automatic logic snoop_parks_on(outcome_t outcome, trk_idx_t trk);
    return snoop_parks(outcome) && (outcome.trk == trk);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
