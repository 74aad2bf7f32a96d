// -----------------------------------------------------------------------------
// tests_repairs.svh : fill replays, snoops on merged trackers, GO states
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  // Idle read hit (AR to first R) and the tracker loop at 144 cycles less the
  // host's own time, both from the Limits
  localparam int FillHitBound = 10;
  localparam int FillLoopOverhead = 10;
  localparam int FillBoundMargin = 2;
  localparam int FillReadsPerLine = 2;
  localparam int FillHostShort = 17;

  localparam int FillSnoopBound = 40;
  localparam int FillSnoopOffsets = 5;
  localparam int FillMergeLatency = 40;
  localparam int FillMergeDelay = 8;
  localparam int FillDataLead = 17;
  localparam int FillDataLeadShort = 2;
  localparam int FillBusyLines = 16;
  localparam int FillBusyWeight = 16;
  localparam int FillBusySet = 40;
  localparam int FillBusyTag = 3900;

  localparam int FillOwnHold = 200;
  localparam int FillOwnHoldShort = 16;

  // Primary access and the access of port 1 merged into its tracker
  localparam int FillReadRead = 0;
  localparam int FillWriteWrite = 1;
  localparam int FillWriteRead = 2;
  localparam int FillFullRead = 3;
  localparam int FillAtomicRead = 4;
  localparam int FillKinds = 5;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  static function automatic int fill_ceil(int value, int step);
    return (value + step - 1) / step;
  endfunction

  static function automatic int fill_done(eng_op ops[$]);
    int done = 0;
    foreach (ops[i]) if (ops[i].done) done++;
    return done;
  endfunction

  static function automatic string fill_kind_name(int kind);
    case (kind)
      FillReadRead:   return "read with a merged read";
      FillWriteWrite: return "partial write with a merged write";
      FillWriteRead:  return "partial write with a merged read";
      FillFullRead:   return "full-line write with a merged read";
      default:        return "atomic with a merged read";
    endcase
  endfunction

  static function automatic string fill_go_name(go_state_e go);
    case (go)
      GoI:     return "GO-I";
      GoS:     return "GO-S";
      GoE:     return "GO-E";
      GoM:     return "GO-M";
      default: return "GO-Err";
    endcase
  endfunction

  static function automatic d2h_req_opcode_e fill_opcode(int kind);
    case (kind)
      FillReadRead: return D2hRdShared;
      FillFullRead: return D2hRdOwnNoData;
      default:      return D2hRdOwn;
    endcase
  endfunction

  // Read hits of the other ports on 16 resident lines of bank 0, which take
  // the bank's lookups that the tracker's own operations need after its fill
  static task automatic fill_busy_bank(tb_env env, int weight);
    logic [7:0] weights[8];
    line_addr_t base = line_at(env, 0, FillBusySet, FillBusyTag);
    eng_op      ops[$];
    if (env.cfg.num_ports < 3) return;
    for (int p = 0; p < 8; p++) weights[p] = (p >= 2) ? 8'(weight) : 8'd1;
    env.set_weights(weights);
    for (int i = 0; i < FillBusyLines; i++) begin
      int    port = 2 + i % (int'(env.cfg.num_ports) - 2);
      eng_op op;
      op =
          env.ports[port].read_line(base + line_addr_t'(i * NumBanks), 1, axi_id_t'(port * 16 + 8));
      env.ports[port].push(op);
      ops.push_back(op);
    end
    foreach (ops[i]) env.wait_op(ops[i]);
    env.wait_quiet();
    for (int p = 2; p < int'(env.cfg.num_ports); p++) begin
      env.ports[p].gen_mode      = 3;
      env.ports[p].gen_pct       = 100;
      env.ports[p].region_base   = base;
      env.ports[p].region_lines  = FillBusyLines;
      env.ports[p].stream_stride = NumBanks;
    end
  endtask

  // ===========================================================================
  // Reads of more lines of one set than its free ways
  // ===========================================================================
  // Seed 1 (and 4, 7 and so on): ports 0 and 1 read lines X and Y of one set
  // in one cycle with a single allowed way, the host at 17 cycles. Seeds 2 and
  // 3: eight reads of each port, 16 lines of one set over all eight ways, the
  // host at 29 and 30 cycles. No snoops, so only the fill's own read may use
  // a filled line first, and every line takes one RdShared. The check allows
  // two.
  //
  // A round is one allocation per allowed way: the miss's D2H request and the
  // host, the release of the tracker after the fill, and the read presented
  // again as a hit. The rounds run one after another, and the bound is twice
  // their sum. +BOUND gives another bound, to follow a failing run further.
  static task automatic t_livelock_set_reads(tb_env env);
    int          seed = test_seed();
    int          variant = (seed - 1) % 3;
    int          reads_per_port = (variant == 0) ? 1 : 8;
    int          host = (variant == 0) ? FillHostShort : (variant == 1 ? 29 : 30);
    int          ways = (variant == 0) ? 1 : int'(NumWays);
    int          bank = seed % 4;
    int          set = (3 + 5 * seed) % int'(env.cfg.bank_sets);
    int          lines_total = 2 * reads_per_port;
    int          rounds = fill_ceil(lines_total, ways);
    int          bound;
    int          fetches = 0;
    int          worst_line = 0;
    longint      start;
    longint      last_end;
    line_addr_t  lines[$];
    eng_op       ops[$];
    string       what;

    bound = FillBoundMargin * rounds * (host + FillLoopOverhead + FillHitBound);
    void'($value$plusargs("BOUND=%d", bound));
    what  = (variant == 0) ? $sformatf(
        "two reads, way mask 0x01, host at %0d cycles", host
    ) : $sformatf(
        "16 reads over eight ways, host at %0d cycles", host
    );
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = host;
    start_up(env);
    if (variant == 0) env.set_way_mask(0, 8'h01);
    env.wait_cycles(4);

    // Every read presented together, port 0 and port 1 alike
    for (int k = 0; k < reads_per_port; k++) begin
      for (int p = 0; p < 2; p++) begin
        line_addr_t line = line_at(env, bank, set, 4000 + 16 * seed + 8 * p + k);
        eng_op      op = env.ports[p].read_line(line, 1, axi_id_t'(p * 16 + k));
        env.ports[p].push(op);
        ops.push_back(op);
        lines.push_back(line);
      end
    end
    start = env.cycle;
    while (fill_done(ops) < ops.size() && env.cycle - start < longint'(bound)) env.wait_cycles(1);

    foreach (lines[i]) begin
      int n = reqs_on(env, lines[i], start, D2hRdShared);
      fetches += n;
      if (n > worst_line) worst_line = n;
    end
    last_end = start;
    foreach (ops[i]) if (ops[i].done && ops[i].t_end > last_end) last_end = ops[i].t_end;
    $display(
        "[%0d] %s: %s (bank %0d set %0d), %0d of %0d reads answered, last at %0d cycles, %0d RdShared, bound %0d cycles",
        env.cycle, env.test_name, what, bank, set, fill_done(ops), ops.size(), last_end - start,
        fetches, bound);
    if (fill_done(ops) < ops.size()) begin
      foreach (ops[i])
      if (!ops[i].done)
        $display(
            "  %s not answered, %0d RdShared of line 0x%0h",
            ops[i].name(),
            reqs_on(
                env, lines[i], start, D2hRdShared
            ),
            lines[i]
        );
      env.model.error($sformatf(
                      "%s: %0d of %0d reads answered within %0d cycles, %0d RdShared sent",
                      what,
                      fill_done(
                          ops
                      ),
                      ops.size(),
                      bound,
                      fetches
                      ));
    end
    foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, what);
    if (worst_line > FillReadsPerLine)
      env.model.error($sformatf(
                      "%s: %0d RdShared for one line, at most %0d expected with no snoops",
                      what,
                      worst_line,
                      FillReadsPerLine
                      ));
    env.measure("livelock_set_reads", real'(last_end - start));
    env.set_way_mask(0, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Snoop with the GO of a tracker holding a merged request
  // ===========================================================================
  // Port 1's access merges into the tracker of port 0's miss while the host
  // holds it. The host sends the data first (none for RdOwnNoData) and the GO
  // 17 cycles later (2 for even seeds), and a SnpData to the line in the
  // cycle of the GO or up to four cycles after it. The snoop is ordered after
  // the GO and waits for the release, so the Limits give it 40 cycles from
  // the H2D Req, or from port 0's write when the answer follows that write.
  //
  // The other ports read hits in the same bank at weight 16 against 1, so
  // the lookups of ports 0 and 1 after the fill come late. Neither the read
  // presented again nor a merged request may hold the answer. +OFFSETS sets
  // the number of snoop offsets and +BUSY_WEIGHT the weight, 0 for no reads.
  static task automatic t_snoop_go_merged_read(tb_env env);
    int     seed = test_seed();
    int     lead = (seed % 2 == 1) ? FillDataLead : FillDataLeadShort;
    int     offsets = FillSnoopOffsets;
    int     busy_weight = FillBusyWeight;
    int     cases = 0;
    longint worst = 0;
    string  late[$];
    if (env.cfg.num_ports < 2) begin
      env.model.error("snoop_go_merged_read needs two ports");
      env.finish();
    end
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = FillMergeLatency;
    void'($value$plusargs("OFFSETS=%d", offsets));
    void'($value$plusargs("BUSY_WEIGHT=%d", busy_weight));
    start_up(env);
    if (busy_weight > 0) fill_busy_bank(env, busy_weight);

    for (int kind = 0; kind < FillKinds; kind++) begin
      for (int offset = 0; offset < offsets; offset++) begin
        int         index = kind * offsets + offset;
        line_addr_t line = line_at(env, 0, (8 + index) % int'(env.cfg.bank_sets), 3100 + seed);
        d2h_req_opcode_e opcode = fill_opcode(kind);
        bit         owned = (kind != FillReadRead);
        mesi_e      granted = owned ? MesiM : MesiS;
        longint     from = env.cycle;
        longint     latency;
        longint     reference;
        eng_op      ops[$];
        eng_op      op;
        host_txn    t;
        pin_req     r;
        string      what;

        env.host.hold_go_cycles        = (opcode == D2hRdOwnNoData) ? 0 : lead;
        env.host.snoop_after_go        = 1;
        env.host.snoop_after_go_op     = SnpData;
        env.host.snoop_after_go_states = owned ? 5'b01100 : 5'b00010;
        env.host.snoop_after_go_delay  = offset;
        env.host.snoop_after_go_txn    = null;

        // Primary of port 0
        case (kind)
          FillReadRead: op = env.ports[0].read_line(line, 1, 8'h05);
          FillFullRead: op = env.ports[0].write_bytes(line, tb_rand::line(), '1, 1, 8'h06);
          FillAtomicRead:
          op = env.ports[0].atomic(paddr_of(line) + 52'h8, 6'b100000, 3, 128'd1 + 128'(seed), '0,
                                   8'h87);
          default:
          op = env.ports[0].write_bytes(line, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1,
                                        8'h06);
        endcase
        env.ports[0].push(op);
        ops.push_back(op);
        wait_req(env, line, from, opcode);
        r = first_req(env, line, from, opcode);

        // Member of port 1 while the tracker waits for the host
        env.wait_cycles(FillMergeDelay);
        if (kind == FillWriteWrite)
          op = env.ports[1].write_bytes(
              line, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h2, 1, 8'h16
          );
        else op = env.ports[1].read_line(line, 1, 8'h15);
        env.ports[1].push(op);
        ops.push_back(op);

        foreach (ops[i]) env.wait_op(ops[i]);
        env.wait_cycles(offset + 4);
        t = env.host.snoop_after_go_txn;
        what = $sformatf("%s, data %0d cycles ahead of the GO, SnpData %0d cycles after it",
                         fill_kind_name(kind), opcode == D2hRdOwnNoData ? 0 : lead, offset);
        if (t == null) begin
          env.model.error($sformatf("line 0x%0h, %s: no snoop followed the GO", line, what));
          continue;
        end
        env.wait_txn(t);
        foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, what);

        // One request for the group, and the snoop offset from its GO
        if (r.time_go < 0 || t.t_snoop - r.time_go != longint'(offset))
          env.model.error($sformatf(
                          "line 0x%0h, %s: snoop sent at %0d with the GO at %0d",
                          line,
                          what,
                          t.t_snoop,
                          r.time_go
                          ));
        if (reqs_any(env, line, from) - reqs_any(env, line, t.t_snoop) != 1)
          env.model.error($sformatf(
                          "line 0x%0h, %s: %0d requests ahead of the snoop, expected one for the group",
                          line,
                          what,
                          reqs_any(
                              env, line, from
                          ) - reqs_any(
                              env, line, t.t_snoop
                          )
                          ));

        expect_snoop(env, t, granted, MesiS, owned, what);
        // The data is in ahead of the GO, and the GO no later than the snoop
        reference = t.t_snoop;
        if (owned && ops[0].t_end > reference && ops[0].t_end < t.t_rsp) reference = ops[0].t_end;
        latency = t.t_rsp - reference;
        if (latency > worst) worst = latency;
        $display(
            "[%0d] %s: line 0x%0h cqid 0x%0h, %s: GO %0d, snoop %0d, primary done %0d, answer %0d, %0d cycles",
            env.cycle, env.test_name, line, r.req.cqid, what, r.time_go, t.t_snoop, ops[0].t_end,
            t.t_rsp, latency);
        if (latency > longint'(FillSnoopBound))
          late.push_back($sformatf(
                         "line 0x%0h, %s: H2D Req at %0d answered at %0d, %0d cycles",
                         line,
                         what,
                         t.t_snoop,
                         t.t_rsp,
                         latency
                         ));
        env.wait_cycles(20);
        cases++;
      end
    end

    env.host.snoop_after_go       = 0;
    env.host.snoop_after_go_delay = 0;
    env.host.hold_go_cycles       = 0;
    env.cfg.fixed_latency         = 0;
    foreach (late[i]) $display("  late snoop answer: %s", late[i]);
    if (cases != FillKinds * offsets)
      env.model.error($sformatf("only %0d of %0d cases ran", cases, FillKinds * offsets));
    if (late.size() > 0)
      env.model.error($sformatf(
                      "%0d of %0d snoops answered after more than %0d cycles, worst %0d",
                      late.size(),
                      cases,
                      FillSnoopBound,
                      worst
                      ));
    env.measure("snoop_go_merged_read", real'(worst));
    $display("%s: %0d cases, worst snoop answer %0d cycles, %0d merges", env.test_name, cases,
             worst, env.model.merges);
    env.finish();
  endtask

  // ===========================================================================
  // GO-S for RdOwnNoData
  // ===========================================================================
  // A full-line allocating write to a line held I sends RdOwnNoData, which is
  // no read tracker. The host sends GO-S at once, a protocol error that is
  // dropped, and its allowed GO 200 cycles later (16 for even seeds). One case
  // per reset, so each GO-S is the first error in PROTO_ERR_LOG.
  static task automatic t_go_s_rdownnodata(tb_env env);
    go_state_e finals[4] = '{GoE, GoM, GoI, GoErr};
    int        seed = test_seed();
    int        hold = (seed % 2 == 1) ? FillOwnHold : FillOwnHoldShort;
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = 4;
    start_up(env);
    env.csr_write(CoverRegIrqEnable, 32'h1 << CoverIrqProto);

    foreach (finals[k]) begin
      line_addr_t line = line_at(env, k, (20 + seed) % int'(env.cfg.bank_sets), 3300 + seed);
      longint     from = env.cycle;
      longint     dropped_at;
      string      what = $sformatf("RdOwnNoData with GO-S, then %s", fill_go_name(finals[k]));
      eng_op      op;
      eng_op      check;
      pin_req     r;
      pin_req     again;
      int         reqs_prior;

      env.host.hold_own_cycles = hold;
      env.host.forced_go_valid = 1;
      env.host.forced_go       = finals[k];
      op = env.ports[0].write_bytes(line, tb_rand::line(), '1, 1, 8'h31);
      env.ports[0].push(op);
      wait_request(env, line, D2hRdOwnNoData, r);
      send_raw_rsp(env, H2dGo, GoS, r.req.cqid);
      dropped_at = env.cycle;

      // Nothing more for the line until the allowed GO
      while (!r.go_seen) begin
        if (reqs_any(env, line, from) != 1) begin
          env.model.error($sformatf(
                          "%s: %s on cqid 0x%0h at %0d after the GO-S near %0d, before an allowed GO",
                          what,
                          env.model.req_history[env.model.req_history.size()-1].req.opcode.name(),
                          env.model.req_history[env.model.req_history.size()-1].req.cqid,
                          env.model.req_history[env.model.req_history.size()-1].time_sent,
                          dropped_at
                          ));
          break;
        end
        env.wait_cycles(1);
      end
      env.host.hold_own_cycles = 0;
      env.wait_op(op);
      expect_resp(env, op, (finals[k] == GoErr) ? AxiRespSlvErr : AxiRespOkay, what);
      expect_proto(env, ProtoGoState, r.req.cqid, what);

      // Outcome of the allowed GO
      again = first_req(env, line, from, D2hItoMWr);
      if (finals[k] == GoI) begin
        if (again == null || again.req.cqid != r.req.cqid || again.time_sent < r.time_go || reqs_on(
                env, line, from, D2hItoMWr
            ) != 1)
          env.model.error($sformatf(
                          "%s: %0d ItoMWr, expected one on cqid 0x%0h after the GO-I at %0d",
                          what,
                          reqs_on(
                              env, line, from, D2hItoMWr
                          ),
                          r.req.cqid,
                          r.time_go
                          ));
      end else if (reqs_any(env, line, from) != 1) begin
        env.model.error($sformatf(
                        "%s: %0d requests for the line, expected the RdOwnNoData only",
                        what,
                        reqs_any(
                            env, line, from
                        )
                        ));
      end

      // A line installed by GO-E or GO-M serves the next read
      reqs_prior = reqs_any(env, line, from);
      env.read_line(1, line, 1, check);
      expect_resp(env, check, AxiRespOkay, {what, ": read afterwards"});
      if ((finals[k] inside {GoE, GoM}) != (reqs_any(env, line, from) == reqs_prior))
        env.model.error(
            $sformatf(
            "%s: read afterwards sent %0d requests", what, reqs_any(env, line, from) - reqs_prior));
      $display("[%0d] %s: %s, cqid 0x%0h, GO-S near %0d, allowed GO at %0d, B at %0d", env.cycle,
               env.test_name, what, r.req.cqid, dropped_at, r.time_go, op.t_end);
      if (k + 1 < $size(finals)) fresh_epoch(env);
    end
    env.host.forced_go_valid = 0;
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_repairs_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "livelock_set_reads":   t_livelock_set_reads(env);
      "snoop_go_merged_read": t_snoop_go_merged_read(env);
      "go_s_rdownnodata":     t_go_s_rdownnodata(env);
      default:                found = 0;
    endcase
  endtask
