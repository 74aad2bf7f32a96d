// -----------------------------------------------------------------------------
// tb_cover.svh : functional coverage sampled at the testbench monitors
// -----------------------------------------------------------------------------
typedef class eng_op;

// Line state a snoop meets, as the reference model holds it
typedef enum int {
  SnoopMetI,
  SnoopMetS,
  SnoopMetE,
  SnoopMetM,
  SnoopMetTrackerBeforeGo,
  SnoopMetTrackerAfterGo,
  SnoopMetEvictBeforePull,
  SnoopMetEvictAfterPull
} snoop_met_e;

// H2D message against the tracker state it finds
typedef enum int {
  MsgGoWaiting,
  MsgGoAfterData,
  MsgGoAfterPull,
  MsgPullWaiting,
  MsgPullAfterGo,
  MsgGoPullWaiting,
  MsgDataWaiting,
  MsgDataAfterGo
} msg_met_e;

typedef enum int {
  EccOnRead,
  EccOnPartialWrite,
  EccOnAtomic,
  EccOnSnoopData,
  EccOnEvictData
} ecc_use_e;

// Review rows, in the order of the review table
typedef enum int {
  Dr01,
  Dr02,
  Dr03,
  Dr04,
  Dr05,
  Dr06,
  Dr07,
  Dr08,
  Dr09,
  Dr10,
  Dr11,
  Dr12,
  Dr13,
  Dr14,
  Dr15,
  Dr16,
  Dr17,
  Dr18,
  Dr19,
  Dr20,
  Dr21,
  Dr22,
  Rc1,
  Rc2,
  Rc3,
  Rc4,
  ReviewRows
} review_row_e;

typedef enum int {
  CornerSnoopAfterGoE,
  CornerSnoopEvictBeforePull,
  CornerGoErrRdOwnWrite,
  CornerFalseSharing,
  CornerQuotaSnoops,
  CornerCases
} corner_e;

class tb_cover;
  tb_cfg       cfg;
  dh_ref_model model;

  // register shadows
  int          port_part[MaxPorts];
  int          pool_cap[MaxPartitions];
  int          reserve[MaxPartitions];
  logic [7:0]  way_mask[MaxPartitions];
  bit          evict_reserved;
  bit          flush_busy;

  // event history
  int          port_open[MaxPorts];
  longint      go_cycle[NumBanks];
  longint      open_cycle[NumBanks];
  longint      rdcurr_cycle[line_addr_t];
  longint      own_go_cycle[line_addr_t];
  int          fill_group[line_addr_t];
  int          flips[line_addr_t][int];
  bit          cpu_took[line_addr_t];
  int          ping_pong[line_addr_t];
  longint      counter_seen[MaxPartitions][5];

  // ===========================================================================
  // Covergroups
  // ===========================================================================
  covergroup cg_request with function sample (d2h_req_opcode_e code);
    opcode: coverpoint code {
      bins rd_curr = {D2hRdCurr};
      bins rd_shared = {D2hRdShared};
      bins rd_own = {D2hRdOwn};
      bins rd_any = {D2hRdAny};
      bins rd_own_no_data = {D2hRdOwnNoData};
      bins ito_m_wr = {D2hItoMWr};
      bins wr_cur = {D2hWrCur};
      bins wr_inv = {D2hWrInv};
      bins cl_flush = {D2hClFlush};
      bins clean_evict = {D2hCleanEvict};
      bins dirty_evict = {D2hDirtyEvict};
      bins cache_flushed = {D2hCacheFlushed};
    }
  endgroup

  covergroup cg_response with function sample (msg_met_e found);
    met: coverpoint found {
      bins go_waiting = {MsgGoWaiting};
      bins go_after_data = {MsgGoAfterData};
      bins go_after_pull = {MsgGoAfterPull};
      bins pull_waiting = {MsgPullWaiting};
      bins pull_after_go = {MsgPullAfterGo};
      bins go_pull_waiting = {MsgGoPullWaiting};
      bins data_waiting = {MsgDataWaiting};
      bins data_after_go = {MsgDataAfterGo};
    }
  endgroup

  // GO states against the tracker state, for GO messages only
  covergroup cg_go with function sample (go_state_e state, bit after_data);
    go_state: coverpoint state {
      bins go_i = {GoI};
      bins go_s = {GoS};
      bins go_e = {GoE};
      bins go_m = {GoM};
      bins go_err = {GoErr};
    }
    order: coverpoint after_data {bins waiting = {0}; bins after_data = {1};}
    state_order: cross go_state, order;
  endgroup

  covergroup cg_read_order with function sample (d2h_req_opcode_e code, bit go_first);
    opcode: coverpoint code {
      bins rd_shared = {D2hRdShared}; bins rd_any = {D2hRdAny}; bins rd_own = {D2hRdOwn};
    }
    order: coverpoint go_first {bins data_first = {0}; bins go_first = {1};}
    opcode_order: cross opcode, order;
  endgroup

  covergroup cg_snoop with function sample (h2d_snp_opcode_e code, snoop_met_e found);
    opcode: coverpoint code {
      bins snp_data = {SnpData}; bins snp_inv = {SnpInv}; bins snp_cur = {SnpCur};
    }
    met: coverpoint found {
      bins line_i = {SnoopMetI};
      bins line_s = {SnoopMetS};
      bins line_e = {SnoopMetE};
      bins line_m = {SnoopMetM};
      bins tracker_before_go = {SnoopMetTrackerBeforeGo};
      bins tracker_after_go = {SnoopMetTrackerAfterGo};
      bins evict_before_pull = {SnoopMetEvictBeforePull};
      bins evict_after_pull = {SnoopMetEvictAfterPull};
    }
    opcode_met: cross opcode, met;
  endgroup

  covergroup cg_atomic with function sample (amo_kind_e amo, mesi_e held);
    kind: coverpoint amo {
      bins store = {AmoStore};
      bins load = {AmoLoad};
      bins swap = {AmoSwap};
      bins compare = {AmoCompare};
    }
    state: coverpoint held {
      bins miss = {MesiI, MesiS}; bins line_e = {MesiE}; bins line_m = {MesiM};
    }
    kind_state: cross kind, state;
  endgroup

  covergroup cg_ecc with function sample (ecc_use_e where, bit is_double);
    usage: coverpoint where {
      bins read = {EccOnRead};
      bins partial_write = {EccOnPartialWrite};
      bins atomic = {EccOnAtomic};
      bins snoop_data = {EccOnSnoopData};
      bins evict_data = {EccOnEvictData};
    }
    error: coverpoint is_double {bins single = {0}; bins double = {1};}
    usage_error: cross usage, error;
  endgroup

  covergroup cg_flush with function sample (flush_cmd_e code);
    command: coverpoint code {
      bins by_address = {FlushAddr}; bins by_partition = {FlushPartition}; bins all = {FlushAll};
    }
  endgroup

  covergroup cg_counter with function sample (int part_index, int kind_index);
    partition: coverpoint part_index {
      bins part0 = {0};
      bins part1 = {1};
      bins part2 = {2};
      bins part3 = {3};
      bins part4 = {4};
      bins part5 = {5};
      bins part6 = {6};
      bins part7 = {7};
    }
    kind: coverpoint kind_index {
      bins hits = {0};
      bins misses = {1};
      bins snoops = {2};
      bins evictions = {3};
      bins tracker_full = {4};
    }
    partition_kind: cross partition, kind;
  endgroup

  // AR and AW accepted in one cycle on a port
  covergroup cg_ready_pair with function sample (bit half, bit early, bit back);
    half_room: coverpoint half {bins below = {0}; bins half_or_more = {1};}
    early_drop: coverpoint early {bins seen = {1};}
    ready_back: coverpoint back {bins seen = {1};}
  endgroup

  covergroup cg_corner with function sample (bit [CornerCases-1:0] hit);
    snoop_after_go_e: coverpoint hit[CornerSnoopAfterGoE] {bins hit = {1};}
    snoop_evict_before_pull: coverpoint hit[CornerSnoopEvictBeforePull] {bins hit = {1};}
    go_err_rdown_write: coverpoint hit[CornerGoErrRdOwnWrite] {bins hit = {1};}
    false_sharing: coverpoint hit[CornerFalseSharing] {bins hit = {1};}
    quota_snoops: coverpoint hit[CornerQuotaSnoops] {bins hit = {1};}
  endgroup

  covergroup cg_review with function sample (bit [ReviewRows-1:0] hit);
    dr01: coverpoint hit[Dr01] {bins hit = {1};}
    dr02: coverpoint hit[Dr02] {bins hit = {1};}
    dr03: coverpoint hit[Dr03] {bins hit = {1};}
    dr04: coverpoint hit[Dr04] {bins hit = {1};}
    dr05: coverpoint hit[Dr05] {bins hit = {1};}
    dr06: coverpoint hit[Dr06] {bins hit = {1};}
    dr07: coverpoint hit[Dr07] {bins hit = {1};}
    dr08: coverpoint hit[Dr08] {bins hit = {1};}
    dr09: coverpoint hit[Dr09] {bins hit = {1};}
    dr10: coverpoint hit[Dr10] {bins hit = {1};}
    dr11: coverpoint hit[Dr11] {bins hit = {1};}
    dr12: coverpoint hit[Dr12] {bins hit = {1};}
    dr13: coverpoint hit[Dr13] {bins hit = {1};}
    dr14: coverpoint hit[Dr14] {bins hit = {1};}
    dr15: coverpoint hit[Dr15] {bins hit = {1};}
    dr16: coverpoint hit[Dr16] {bins hit = {1};}
    dr17: coverpoint hit[Dr17] {bins hit = {1};}
    dr18: coverpoint hit[Dr18] {bins hit = {1};}
    dr19: coverpoint hit[Dr19] {bins hit = {1};}
    dr20: coverpoint hit[Dr20] {bins hit = {1};}
    dr21: coverpoint hit[Dr21] {bins hit = {1};}
    dr22: coverpoint hit[Dr22] {bins hit = {1};}
    rc1: coverpoint hit[Rc1] {bins hit = {1};}
    rc2: coverpoint hit[Rc2] {bins hit = {1};}
    rc3: coverpoint hit[Rc3] {bins hit = {1};}
    rc4: coverpoint hit[Rc4] {bins hit = {1};}
  endgroup

  function new();
    cg_request    = new();
    cg_response   = new();
    cg_go         = new();
    cg_read_order = new();
    cg_snoop      = new();
    cg_atomic     = new();
    cg_ecc        = new();
    cg_flush      = new();
    cg_counter    = new();
    cg_ready_pair = new();
    cg_corner     = new();
    cg_review     = new();
  endfunction

  function void attach(tb_cfg cfg, dh_ref_model model);
    this.cfg   = cfg;
    this.model = model;
    foreach (pool_cap[n]) begin
      pool_cap[n] = int'(cfg.num_trackers);
      reserve[n]  = 0;
      way_mask[n] = 8'hff;
    end
    foreach (go_cycle[b]) begin
      go_cycle[b]   = -10;
      open_cycle[b] = -10;
    end
  endfunction

  function void review(review_row_e row);
    bit [ReviewRows-1:0] hit = '0;
    hit[row] = 1'b1;
    cg_review.sample(hit);
  endfunction

  function void corner(corner_e which);
    bit [CornerCases-1:0] hit = '0;
    hit[which] = 1'b1;
    cg_corner.sample(hit);
  endfunction

  // ===========================================================================
  // Model queries
  // ===========================================================================
  function mesi_e line_state(line_addr_t line);
    return model.dev.exists(line) ? model.dev[line].state : MesiI;
  endfunction

  function pin_req request_on(line_addr_t line, bit eviction);
    foreach (model.reqs[c])
    if (model.reqs[c].req.addr == line &&
          (model.reqs[c].req.opcode inside {D2hDirtyEvict, D2hCleanEvict}) == eviction &&
          model.reqs[c].req.opcode != D2hCacheFlushed)
      return model.reqs[c];
    return null;
  endfunction

  function bit access_of(line_addr_t line, int kind, int other_than);
    if (!model.inflight.exists(line)) return 0;
    foreach (model.inflight[line][i]) begin
      eng_access a = model.inflight[line][i];
      int        a_kind = a.is_atomic ? 2 : (a.is_write ? 1 : 0);
      if (a_kind == kind && a.port != other_than) return 1;
    end
    return 0;
  endfunction

  // Partition of a tracker, taken from its oldest engine access
  function int owner_of(pin_req r);
    if (model.inflight.exists(r.req.addr) && model.inflight[r.req.addr].size() > 0)
      return port_part[model.inflight[r.req.addr][0].port];
    foreach (r.member_ports[p]) if (r.member_ports[p]) return port_part[p];
    return -1;
  endfunction

  function int group_of(int part);
    if (way_mask[part] == 8'h0f) return 0;
    if (way_mask[part] == 8'hf0) return 1;
    return -1;
  endfunction

  // Partitions holding every tracker they may take
  function bit [MaxPartitions-1:0] at_quota();
    int                     live[MaxPartitions];
    int                     total = 0;
    int                     reserved = 0;
    bit [MaxPartitions-1:0] full = '0;
    foreach (live[n]) begin
      live[n] = 0;
      reserved += reserve[n];
    end
    foreach (model.reqs[c]) begin
      cqid_fields_t id = model.reqs[c].req.cqid;
      int           owner;
      if (id.kind != CqidTracker || model.reqs[c].req.opcode == D2hCacheFlushed) continue;
      total++;
      owner = owner_of(model.reqs[c]);
      if (owner >= 0) live[owner]++;
    end
    for (int n = 0; n < int'(cfg.num_partitions); n++) begin
      int limit = reserve[n] + int'(cfg.num_trackers) - reserved;
      if (pool_cap[n] < limit) limit = pool_cap[n];
      if (live[n] >= limit || total >= int'(cfg.num_trackers)) full[n] = 1'b1;
    end
    return full;
  endfunction

  function int evictions_live();
    int count = 0;
    foreach (model.reqs[c])
    if (model.reqs[c].req.opcode inside {D2hDirtyEvict, D2hCleanEvict}) count++;
    return count;
  endfunction

  function int trackers_live();
    int count = 0;
    foreach (model.reqs[c]) begin
      cqid_fields_t id = model.reqs[c].req.cqid;
      if (id.kind == CqidTracker) count++;
    end
    return count;
  endfunction

  function int ports_busy(int part);
    int count = 0;
    foreach (port_open[p]) if (port_open[p] > 0 && port_part[p] == part) count++;
    return count;
  endfunction

  function bit other_partition_busy(int part);
    foreach (port_open[p]) if (port_open[p] > 0 && port_part[p] != part) return 1;
    return 0;
  endfunction

  function void ecc_used(line_addr_t line, ecc_use_e where);
    bit is_double = 0;
    if (!flips.exists(line)) return;
    foreach (flips[line][w]) if (flips[line][w] > 1) is_double = 1;
    cg_ecc.sample(where, is_double);
    if (is_double && where == EccOnPartialWrite) review(Dr09);
    flips.delete(line);
  endfunction

  // ===========================================================================
  // Engine side
  // ===========================================================================
  function void eng_open(eng_op op);
    int                     part = port_part[op.port];
    line_addr_t             first;
    int                     bank;
    bit [MaxPartitions-1:0] full;
    if (op.lines.size() == 0) return;
    first = op.lines[0];
    bank  = int'(first % line_addr_t'(NumBanks));
    port_open[op.port]++;
    open_cycle[bank] = model.now;
    if (go_cycle[bank] >= model.now - 1) review(Dr05);
    full = (model.reqs.size() > 0) ? at_quota() : '0;
    if (full[part] && op.access[0].group != null) review(Dr07);
    if (full[part] && pool_cap[part] < int'(cfg.num_trackers) && ports_busy(part) >= 4)
      review(Dr13);
    for (int n = 0; n < int'(cfg.num_partitions); n++) if (full[n] && n != part) review(Dr19);
    if (flush_busy) review(Dr22);
    if (op.is_atomic) begin
      amo_kind_e kind = (op.aw.atop[5:4] == 2'b01) ? AmoStore :
                        (op.aw.atop[5:4] == 2'b10) ? AmoLoad : (op.aw.atop[0] ? AmoCompare : AmoSwap);
      cg_atomic.sample(kind, line_state(first));
      if (line_state(first) inside {MesiE, MesiM}) review(Dr14);
    end
    if (!op.is_write && op.lines.size() >= 8 && line_state(first) == MesiI) review(Dr04);

    foreach (op.lines[i]) begin
      line_addr_t line = op.lines[i];
      eng_access  a = op.access[i];
      pin_req     live = model.live_req.exists(line) ? model.live_req[line] : null;
      bit         writer = op.is_write || op.is_atomic;
      if (writer && line_state(
              line
          ) inside {MesiE, MesiM} && (access_of(
              line, 1, op.port
          ) || access_of(
              line, 2, op.port
          )))
        review(Dr01);
      if (fill_group.exists(
              line
          ) && group_of(
              part
          ) >= 0 && fill_group[line] >= 0 && fill_group[line] != group_of(
              part
          ) && line_state(
              line
          ) != MesiI)
        review(Rc4);
      if (live == null) continue;
      if (op.is_write && !op.is_atomic && !a.full && live.req.opcode inside {D2hRdShared, D2hRdAny})
        review(Dr02);
      if (a.group != null && !writer && (live.member_ports & ~(MaxPorts'(1) << op.port)) != '0) begin
        review(Rc3);
        if (live.req.opcode == D2hRdOwnNoData) review(Dr18);
      end
    end
  endfunction

  // A burst of half the room or more, ready low in the next cycle, and ready
  // back in the cycle after
  function void ready_pair(bit half, bit low, bit back);
    cg_ready_pair.sample(half, half && low, back);
  endfunction

  function void eng_close(eng_op op, bit performed);
    if (port_open[op.port] > 0) port_open[op.port]--;
    foreach (op.lines[i]) begin
      if (op.is_atomic) ecc_used(op.lines[i], EccOnAtomic);
      else if (!op.is_write) ecc_used(op.lines[i], EccOnRead);
      else if (!op.access[i].full) ecc_used(op.lines[i], EccOnPartialWrite);
    end
  endfunction

  // ===========================================================================
  // Host side
  // ===========================================================================
  function void d2h_req(d2h_req_t req);
    cqid_fields_t id = req.cqid;
    cg_request.sample(req.opcode);
    if (req.opcode inside {D2hDirtyEvict, D2hCleanEvict}) begin
      if (model.snoop_pending(req.addr)) review(Dr03);
      if (evictions_live() + 1 >= 16) review(Dr16);
      if (evict_reserved && evictions_live() + 1 >= 13) review(Dr21);
      if (req.opcode == D2hDirtyEvict && (access_of(req.addr, 1, -1) || access_of(req.addr, 2, -1)))
        review(Rc1);
      return;
    end
    if (id.kind != CqidTracker || req.opcode == D2hCacheFlushed) return;
    if (req.opcode inside {D2hRdShared, D2hRdAny, D2hRdOwn, D2hRdCurr} &&
        trackers_live() + 1 >= int'(cfg.num_trackers) * 3 / 4)
      review(Dr10);
    if (req.opcode == D2hRdOwn && cpu_took.exists(req.addr)) begin
      cpu_took.delete(req.addr);
      ping_pong[req.addr] = ping_pong.exists(req.addr) ? ping_pong[req.addr] + 1 : 1;
      if (ping_pong[req.addr] >= 2) corner(CornerFalseSharing);
    end
    // a second RdCurr while the one read that asked for it is still open
    if (req.opcode == D2hRdCurr) begin
      if (rdcurr_cycle.exists(
              req.addr
          ) && model.inflight.exists(
              req.addr
          ) && model.inflight[req.addr].size() == 1 && !model.inflight[req.addr][0].is_write &&
              !model.inflight[req.addr][0].is_atomic &&
              model.inflight[req.addr][0].t_begin <= rdcurr_cycle[req.addr])
        review(Rc2);
      rdcurr_cycle[req.addr] = model.now;
    end
  endfunction

  // GO and pull messages as told to the model, and the GO state on the pins
  function void h2d_rsp(h2d_rsp_t rsp, h2d_rsp_t pins);
    pin_req r;
    int     bank;
    if (!model.reqs.exists(rsp.cqid)) return;
    r    = model.reqs[rsp.cqid];
    bank = int'(r.req.addr % line_addr_t'(NumBanks));
    case (rsp.opcode)
      H2dWritePull: cg_response.sample(r.go_seen ? MsgPullAfterGo : MsgPullWaiting);
      H2dGoWritePull: cg_response.sample(MsgGoPullWaiting);
      default: begin
        msg_met_e met = r.data_seen ? MsgGoAfterData : (r.pull_seen ? MsgGoAfterPull : MsgGoWaiting);
        cg_response.sample(met);
        cg_go.sample(rsp.state, r.data_seen);
        if (r.data_seen && r.req.opcode inside {D2hRdShared, D2hRdAny, D2hRdOwn})
          cg_read_order.sample(r.req.opcode, 1'b0);
      end
    endcase
    if (rsp.opcode == H2dWritePull) return;

    if (rsp.state inside {GoS, GoE, GoM} && !(r.req.opcode inside {D2hDirtyEvict, D2hCleanEvict})) begin
      if (go_cycle[bank] >= model.now - 1) review(Dr17);
      if (open_cycle[bank] >= model.now - 1) review(Dr05);
      go_cycle[bank] = model.now;
      if (owner_of(r) >= 0) fill_group[r.req.addr] = group_of(owner_of(r));
    end
    if (r.req.opcode inside {D2hRdOwn, D2hRdOwnNoData} && rsp.state inside {GoE, GoM})
      own_go_cycle[r.req.addr] = model.now;
    if (r.req.opcode == D2hRdShared && pins.state inside {GoE, GoM}) review(Dr15);
    if (r.req.opcode == D2hRdOwn && rsp.state == GoErr && access_of(r.req.addr, 1, -1))
      corner(CornerGoErrRdOwnWrite);
  endfunction

  function void h2d_data(h2d_data_t data);
    pin_req r;
    int     owner;
    if (!model.reqs.exists(data.cqid)) return;
    r = model.reqs[data.cqid];
    cg_response.sample(r.go_seen ? MsgDataAfterGo : MsgDataWaiting);
    if (r.go_seen && r.req.opcode inside {D2hRdShared, D2hRdAny, D2hRdOwn})
      cg_read_order.sample(r.req.opcode, 1'b1);
    owner = owner_of(r);
    if (owner >= 0 && other_partition_busy(owner)) review(Dr12);
  endfunction

  function void h2d_req(h2d_req_t req, bit cpu_write);
    line_addr_t line = req.addr;
    pin_req     r;
    snoop_met_e met;
    if (model.dev.exists(line) && model.dev[line].ev_live) begin
      r   = request_on(line, 1);
      met = (r != null && r.pull_seen) ? SnoopMetEvictAfterPull : SnoopMetEvictBeforePull;
      if (met == SnoopMetEvictBeforePull && r != null && r.req.opcode == D2hDirtyEvict)
        corner(CornerSnoopEvictBeforePull);
    end else if (model.dev.exists(line) && model.dev[line].req_live > 0) begin
      r   = request_on(line, 0);
      met = (r != null && r.go_seen) ? SnoopMetTrackerAfterGo : SnoopMetTrackerBeforeGo;
      if (r != null && $countones(r.member_ports) >= 2 && access_of(line, 1, -1)) review(Dr11);
    end else begin
      met = snoop_met_e'(int'(line_state(line)));
    end
    cg_snoop.sample(req.opcode, met);

    if (own_go_cycle.exists(line) && model.now - own_go_cycle[line] <= 4)
      corner(CornerSnoopAfterGoE);

    if (access_of(line, 2, -1)) review(Dr06);
    if (model.snoops.size() >= 15) review(Dr20);
    if (model.reqs.size() > 0 && at_quota() != '0) corner(CornerQuotaSnoops);
    if (cpu_write && req.opcode == SnpInv) cpu_took[line] = 1;
  endfunction

  function void d2h_data(d2h_data_t data);
    if (model.snoops.exists(data.uqid)) begin
      ecc_used(model.snoops[data.uqid].req.addr, EccOnSnoopData);
    end else if (model.pulls.exists(
            data.uqid
        ) && model.pulls[data.uqid].req.opcode inside {D2hDirtyEvict, D2hCleanEvict}) begin
      ecc_used(model.pulls[data.uqid].req.addr, EccOnEvictData);
    end
  endfunction

  // ===========================================================================
  // Registers and error injection
  // ===========================================================================
  function void csr_write(logic [11:0] addr, logic [31:0] data);
    int part = int'(addr[6:4]);
    if (addr == 12'h010) foreach (port_part[p]) port_part[p] = int'(data[4*p+:3]);
    if (addr >= 12'h100 && addr < 12'h180) begin
      case (addr[3:0])
        4'h0: way_mask[part] = data[7:0];
        4'h4: begin
          reserve[part]  = int'(data[7:0]);
          pool_cap[part] = int'(data[23:16]);
        end
        4'h8: if (data[4:0] != 0) evict_reserved = 1;
        default: ;
      endcase
    end
    if (addr == 12'h030 && data[1:0] != 2'd0) begin
      cg_flush.sample(flush_cmd_e'(data[1:0]));
      if (data[1:0] != 2'(FlushAddr)) begin
        flush_busy = 1;
        foreach (model.inflight[line]) if (model.inflight[line].size() > 0) review(Dr08);
      end
    end
  endfunction

  function void flush_done();
    flush_busy = 0;
  endfunction

  function void counter(int part, int kind, longint value);
    if (value > counter_seen[part][kind]) cg_counter.sample(part, kind);
    counter_seen[part][kind] = value;
  endfunction

  function void flip(line_addr_t line, int position);
    int word = (position < int'(LineWidth)) ? position / 64 : (position - int'(LineWidth)) / 8;
    if (flips.exists(line) && flips[line].exists(word)) flips[line][word]++;
    else flips[line][word] = 1;
  endfunction
endclass

tb_cover functional_cover = new();
