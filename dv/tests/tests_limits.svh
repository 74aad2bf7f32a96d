// -----------------------------------------------------------------------------
// tests_limits.svh : credit shares, pulls after GO-Err, snoops beside held R
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int ShareWarmup = 1500;
  localparam int ShareWindow = 8000;
  localparam int ShareCap = 16;
  localparam int ShareSmallCap = 48;
  localparam int SharePoolReserve = 112;
  localparam int ShareReads = 32;
  localparam int ShareSkews = 16;
  localparam line_addr_t ShareBase = line_addr_t'(46'h600_0000);

  localparam logic [2:0] LimitsPullIdleCode = 3'd6;
  localparam int LimitsPullWatch = 200;

  localparam int HeldReads = 6;
  localparam int HeldAtomicSize = 3;
  localparam int HeldLatency = 30;
  localparam int HeldOwnDelay = 100;
  localparam int HeldMergeDelay = 8;
  localparam int HeldMergeStep = 4;
  localparam int HeldCycles = 400;
  localparam int HeldHold = 200;
  localparam int HeldRounds = 8;
  localparam int HeldSnoopBound = 40;

  // ===========================================================================
  // Tracker credits shared by weight
  // ===========================================================================
  // Ports 0 and 1 of partition 0 each keep 32 distinct-line reads open against
  // a host at 144 cycles, so the partition runs short of tracker credits. The
  // setup is chosen by +SHARE or else by the seed. In a build with partitions
  // to spare: cap (pool cap 16, weights 3:1), pool (shared pool of 16 left by a
  // reserve of 112 in partition 1, weights 3:1) and rewrite (weights 0:0, then
  // 3:1 written under traffic). In a build of one partition: ratio (cap 48,
  // weights 4:2) and equal (cap 48, weights 1:1). Port 1 starts up to 15
  // cycles after port 0, by the seed, so seeds differ in phase.
  static task automatic t_credit_weight_share(tb_env env);
    logic   [7:0] weights[8] = '{8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    logic   [7:0] start_weights[8];
    string        variant;
    int           seed = test_seed();
    bit           one_part = env.cfg.num_partitions < 2;
    int unsigned  warmup = ShareWarmup;
    int unsigned  window = ShareWindow;
    int           cap = ShareCap;
    int           skew = seed % ShareSkews;
    real          worst;
    longint       full_before;
    longint       full_after;
    longint       done_before[2];
    longint       done_after[2];

    if (!$value$plusargs("SHARE=%s", variant)) begin
      if (one_part) variant = (seed % 2 == 1) ? "ratio" : "equal";
      else variant = (seed % 3 == 1) ? "cap" : ((seed % 3 == 2) ? "pool" : "rewrite");
    end
    void'($value$plusargs("SHARE_WARMUP=%d", warmup));
    void'($value$plusargs("SHARE_WINDOW=%d", window));
    void'($value$plusargs("SHARE_SKEW=%d", skew));
    fixed_host(env);
    env.cfg.max_reads = ShareReads;
    start_up(env);

    // Partition and weights
    case (variant)
      "cap", "rewrite": begin
        weights[0] = 8'd3;
        weights[1] = 8'd1;
      end
      "pool": begin
        weights[0] = 8'd3;
        weights[1] = 8'd1;
        cap = 255;
        if (one_part) env.model.error("the pool setup needs a second partition");
        else env.set_trackers(1, SharePoolReserve, int'(env.cfg.num_trackers));
      end
      "ratio": begin
        weights[0] = 8'd4;
        weights[1] = 8'd2;
        cap = ShareSmallCap;
      end
      "equal": cap = ShareSmallCap;
      default: env.model.error($sformatf("unknown share setup %s", variant));
    endcase
    env.set_trackers(0, 0, cap);
    start_weights = weights;
    if (variant == "rewrite") begin
      start_weights[0] = 8'd0;
      start_weights[1] = 8'd0;
    end
    env.set_weights(start_weights);

    // Streams, and the weights written under traffic
    set_gen(env, 0, 2, ShareBase, 0, 1);
    env.wait_cycles(skew);
    set_gen(env, 1, 2, ShareBase + line_addr_t'(46'h10_0000), 0, 1);
    if (variant == "rewrite") begin
      env.wait_cycles(int'(warmup));
      env.set_weights(weights);
    end
    env.wait_cycles(int'(warmup));

    // Window
    env.read_counter(0, CountFull, full_before);
    for (int p = 0; p < 2; p++) done_before[p] = env.ports[p].lines_done;
    share_window(env, 0, 1, weights, int'(window), $sformatf("credit_weight_share %s", variant),
                 worst);
    for (int p = 0; p < 2; p++) done_after[p] = env.ports[p].lines_done;
    env.read_counter(0, CountFull, full_after);
    $display(
        "credit_weight_share %s: weights %0d:%0d, port 0 took %0.1f%%, worst deviation %0.2f%%, %0d tracker-full cycles",
        variant, weights[0], weights[1],
        100.0 * real'(done_after[0] - done_before[0]) / real'(done_after[0] - done_before[0] + done_after[1] - done_before[1]),
        worst, full_after - full_before);
    if (full_after - full_before < longint'(window) / 4)
      env.model.error($sformatf(
                      "partition 0 was short of tracker credits in only %0d of %0d cycles",
                      full_after - full_before,
                      window
                      ));
    env.measure("credit_weight_share", worst);
    env.finish(worst <= real'(FairnessBound), $sformatf(
               "%s: a port was %0.2f%% off its credit share", variant, worst));
  endtask

  // ===========================================================================
  // WritePull after GO-Err
  // ===========================================================================
  // A DirtyEvict or a non-allocating write is answered GO-Err, and the host
  // then sends a WritePull for it 1 to 5 cycles later. The request ended at
  // the GO-Err, so the pull names an idle entry or tracker: it is logged as
  // ProtoPullIdle and no D2H Data is sent for it. The write cases are run
  // with B ready and with B held past the pull. A CleanEvict ends at its GO-I
  // in the same way.
  typedef enum int {
    PullEvict,
    PullClean,
    PullItoMWr,
    PullWrInv,
    PullWrCur
  } pull_case_e;

  // Raw WritePull a given number of cycles after the GO of a request, and the
  // cycle it was sent
  static task automatic pull_after_go(tb_env env, pin_req r, int offset, output longint sent);
    h2d_rsp_t rsp = '0;
    longint   start = env.cycle;
    while (!r.go_seen) begin
      env.wait_cycles(1);
      if (env.cycle - start > 5000) begin
        env.report_outstanding();
        $fatal(1, "[%0d] %s: no GO for cqid 0x%0h", env.cycle, env.test_name, r.req.cqid);
      end
    end
    if (r.go_state != (r.req.opcode == D2hCleanEvict ? GoI : GoErr))
      env.model.tb_error($sformatf(
                         "cqid 0x%0h answered %s, not GO-Err", r.req.cqid, r.go_state.name()));
    env.wait_cycles(offset - 1);
    rsp.opcode = H2dWritePull;
    rsp.state  = GoI;
    rsp.cqid   = r.req.cqid;
    rsp.uqid   = env.host.new_uqid();
    env.host.raw_rsp_q.push_back(rsp);
    while (env.host.raw_rsp_q.size() > 0) env.wait_cycles(1);
    sent = env.cycle - 1;
  endtask

  static task automatic pull_case(tb_env env, pull_case_e kind, int offset, bit b_held);
    line_addr_t      line = line_at(env, 1, 20 + offset, 1600 + int'(kind));
    line_addr_t      other = line_at(env, 1, 20 + offset, 1610 + int'(kind));
    eng_agent        agent = env.port_agent(0);
    d2h_req_opcode_e opcode;
    string           what;
    longint          data_before;
    longint          sent;
    eng_op           op;
    eng_op           first;
    pin_req          r;

    // Fresh registers for the case
    fresh_epoch(env);
    env.csr_write(CoverRegIrqEnable, (32'h1 << CoverIrqProto) | (32'h1 << CoverIrqDrop));
    what = $sformatf("%s, pull %0d cycles after the GO%s", kind.name(), offset,
                     b_held ? ", B held" : "");

    // Request answered GO-Err, or GO-I for a CleanEvict
    case (kind)
      PullEvict: begin
        opcode = D2hDirtyEvict;
        env.set_way_mask(0, 8'h01);
        env.write_bytes(0, line, tb_rand::line(), '1, 1, first);
        env.cfg.go_err_ev_pct = 100;
        op = agent.write_bytes(other, tb_rand::line(), 64'hff, 1, 8'h41);
      end
      PullClean: begin
        opcode = D2hCleanEvict;
        env.set_way_mask(0, 8'h01);
        env.set_policy(0, 1, 0);
        env.cfg.allow_rdany    = 1;
        env.cfg.rdany_s_pct    = 0;
        env.cfg.clean_pull_pct = 0;
        env.read_line(0, line, 1, first);
        op = agent.read_line(other, 1, 8'h45);
      end
      PullItoMWr: begin
        opcode = D2hItoMWr;
        env.cfg.go_err_wr_pct = 100;
        op = agent.write_bytes(line, tb_rand::line(), '1, 0, 8'h42);
      end
      PullWrInv: begin
        opcode = D2hWrInv;
        env.cfg.go_err_wr_pct = 100;
        op = agent.write_bytes(line, tb_rand::line(), 64'h00ff_0000_ff00_00ff, 0, 8'h43);
      end
      default: begin
        opcode = D2hWrCur;
        env.cfg.allow_wrcur = 1;
        env.set_policy(0, 0, 1);
        env.cfg.go_err_wr_pct = 100;
        op = agent.write_bytes(line, tb_rand::line(), '1, 0, 8'h44);
      end
    endcase
    agent.hold_b = b_held;
    agent.push(op);
    wait_request(env, line, opcode, r);
    data_before = env.host.messages_in[2];
    pull_after_go(env, r, offset, sent);
    env.cfg.go_err_ev_pct  = 0;
    env.cfg.go_err_wr_pct  = 0;
    env.cfg.rdany_s_pct    = 30;
    env.cfg.clean_pull_pct = 50;
    env.wait_cycles(LimitsPullWatch);
    agent.hold_b = 0;
    env.wait_op(op);
    $display("[%0d] %s: %s cqid 0x%0h GO %s at %0d, WritePull at %0d", env.cycle, env.test_name,
             opcode.name(), r.req.cqid, r.go_state.name(), r.time_go, sent);

    // Outcome at the engine and at the host
    expect_resp(env, op, (kind inside {PullEvict, PullClean}) ? AxiRespOkay : AxiRespSlvErr, what);
    if (env.host.messages_in[2] != data_before)
      env.model.error($sformatf(
                      "%s: %0d D2H Data messages sent after the GO-Err",
                      what,
                      env.host.messages_in[2] - data_before
                      ));
    expect_proto(env, proto_err_e'(LimitsPullIdleCode), r.req.cqid, what);
    expect_reg(env, CoverRegDropCount, (kind == PullEvict) ? 32'd1 : 32'd0, {what, ": DROP_COUNT"});

    // The lines read back as the host and the model hold them
    env.set_way_mask(0, 8'hff);
    env.set_policy(0, 0, 0);
    env.read_line(1, line, 1, op);
    if (kind inside {PullEvict, PullClean}) env.read_line(1, other, 1, op);
  endtask

  static task automatic t_pull_after_go_err(tb_env env);
    env.cfg.split_pull_pct = 0;
    env.cfg.max_errors     = 100;
    start_up(env);
    for (int offset = 1; offset <= 5; offset++) pull_case(env, PullEvict, offset, 0);
    for (int offset = 1; offset <= 2; offset++) pull_case(env, PullClean, offset, 0);
    for (int kind = int'(PullItoMWr); kind <= int'(PullWrCur); kind++)
      for (int held = 0; held < 2; held++)
        for (int offset = 1; offset <= 3; offset += 2)
          pull_case(env, pull_case_e'(kind), offset, held[0]);
    env.finish();
  endtask

  // ===========================================================================
  // Snoop parked on an atomic while R is held
  // ===========================================================================
  // Port 0 holds RREADY low. Six allocating reads of other lines miss ahead of
  // an atomic that returns data and are answered before the atomic's line, so
  // they fill the return slots and wait on R. In even rounds the atomic sends
  // its own RdOwn. In odd rounds it merges into the RdOwn of a partial write
  // of port 1 to the same bytes. The RdOwn is answered GO-E with a snoop after
  // the GO, in odd rounds late enough to park after the write's replay, so the
  // snoop waits for the atomic. It must be answered within 40 cycles of the
  // fill whatever R does. R is held for 200 cycles after the fill, and once it
  // is released every read and the atomic return their data.
  static task automatic t_snoop_atomic_rready_held(tb_env env);
    h2d_snp_opcode_e snoop_ops[3] = '{SnpInv, SnpData, SnpCur};
    logic      [5:0] atops[3] = '{6'b100000, AtopSwap, AtopCompare};
    int              seed = test_seed();
    eng_agent        agent = env.port_agent(0);
    eng_agent        writer = env.port_agent(1);
    longint          worst = 0;
    start_up(env);
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = HeldLatency;

    for (int round = 0; round < HeldRounds; round++) begin
      bit                    merge = round[0];
      line_addr_t            target = line_at(env, round % 4, 40 + round, 1700 + seed);
      int                    offset = 8 * (round % 8);
      logic [PaddrWidth-1:0] addr = paddr_of(target) + PaddrWidth'(offset);
      logic          [127:0] operand = {tb_rand::next(), tb_rand::next()};
      logic            [5:0] atop = atops[round%3];
      h2d_snp_opcode_e       snoop_op = snoop_ops[(round+seed)%3];
      int                    owns = count_of(env, D2hRdOwn);
      int                    history = env.model.req_history.size();
      longint                from = env.cycle;
      line_t                 value;
      eng_op                 reads[$];
      eng_op                 atomic;
      eng_op                 write;
      host_txn               t;
      pin_req                own;
      longint                fill;
      int                    filled;

      // Host: the RdOwn answered after the reads, and a snoop after its GO
      env.host.hold_own_cycles       = HeldOwnDelay;
      env.host.snoop_after_go        = 1;
      env.host.snoop_after_go_op     = snoop_op;
      env.host.snoop_after_go_states = 5'b01100;
      env.host.snoop_after_go_delay  = merge ? HeldMergeDelay + HeldMergeStep * (round / 2) : round / 2;
      env.host.snoop_after_go_txn    = null;
      agent.hold_r                   = 1;

      // Write of port 1 that the atomic merges into
      if (merge) begin
        write = writer.write_bytes(target, tb_rand::line(), mask_t'(64'hff) << offset, 1,
                                   axi_id_t'('h60 + round));
        writer.push(write);
        wait_count(env, D2hRdOwn, owns + 1);
      end

      // Reads of other lines, then the atomic
      for (int k = 0; k < HeldReads; k++) begin
        reads.push_back(agent.read_line(
                        line_at(env, k % 4, 48 + k, 1710 + seed + round), 1, axi_id_t'('h20 + k)));
        agent.push(reads[k]);
      end
      wait_count(env, D2hRdShared, count_of(env, D2hRdShared) + HeldReads);
      if (atop == AtopCompare && round % 4 == 2 && env.model.current(target, value))
        for (int k = 0; k < 4; k++) operand[k*8+:8] = value[(offset+k)*8+:8];
      atomic = agent.atomic(
          addr,
          atop,
          HeldAtomicSize,
          operand,
          {
            tb_rand::next(), tb_rand::next()
          },
          axi_id_t'('h80 + round)
      );
      agent.push(atomic);

      // The GO and the snoop after it
      while ((env.host.snoop_after_go_txn == null || env.host.snoop_after_go_txn.t_snoop == 0) &&
             env.cycle - from < longint'(HeldCycles))
      env.wait_cycles(1);
      t   = env.host.snoop_after_go_txn;
      own = first_req_from(env, target, D2hRdOwn, history);
      env.host.hold_own_cycles = 0;
      env.host.snoop_after_go  = 0;
      if (count_of(env, D2hRdOwn) != owns + 1)
        env.model.error(
            $sformatf(
            "round %0d: %0d RdOwn for the line, expected one", round, count_of(env, D2hRdOwn) - owns
            ));
      if (t == null || own == null || t.t_snoop == 0) begin
        env.model.error($sformatf(
                        "round %0d: no RdOwn with a snoop after its GO while R was held", round));
        agent.hold_r = 0;
        env.wait_quiet();
        continue;
      end

      // The snoop is answered while R stays held
      while (!t.got_rsp && env.cycle - t.t_snoop < longint'(HeldCycles)) env.wait_cycles(1);
      fill   = (own.time_done > t.t_snoop) ? own.time_done : t.t_snoop;
      filled = reads_filled(env, reads, history, own.time_done);
      if (filled != HeldReads)
        env.model.error($sformatf(
                        "round %0d: %0d of %0d reads of other lines filled ahead of the atomic",
                        round,
                        filled,
                        HeldReads
                        ));
      if (!t.got_rsp || t.t_rsp - fill > longint'(HeldSnoopBound))
        env.model.error($sformatf(
                        "round %0d: %s line 0x%0h %s %0d cycles after the fill at %0d with R held, bound %0d",
                        round,
                        snoop_op.name(),
                        target,
                        t.got_rsp ? "answered" : "unanswered",
                        (t.got_rsp ? t.t_rsp : env.cycle) - fill,
                        fill,
                        HeldSnoopBound
                        ));
      if (t.got_rsp && t.t_rsp - fill > worst) worst = t.t_rsp - fill;
      $display("[%0d] %s: round %0d %s%s, %s after GO at %0d, fill %0d, answered at %0d",
               env.cycle, env.test_name, round, atomic.name(), merge ? " merged" : "",
               snoop_op.name(), own.time_go, fill, t.got_rsp ? t.t_rsp : -1);

      // R released: every read and the atomic return their data
      while (env.cycle - fill < longint'(HeldHold)) env.wait_cycles(1);
      agent.hold_r = 0;
      foreach (reads[k]) begin
        env.wait_op(reads[k]);
        expect_resp(env, reads[k], AxiRespOkay, "read beside the held atomic");
      end
      env.wait_op(atomic);
      expect_resp(env, atomic, AxiRespOkay, "atomic with R held");
      if (merge) begin
        env.wait_op(write);
        expect_resp(env, write, AxiRespOkay, "write of port 1 beside the atomic");
      end
      env.wait_txn(t);
      if (t.t_rsp - fill > longint'(HeldSnoopBound))
        $display(
            "[%0d] %s: round %0d snoop answered at %0d, %0d cycles after the fill",
            env.cycle,
            env.test_name,
            round,
            t.t_rsp,
            t.t_rsp - fill
        );
      env.wait_quiet();
    end
    env.cfg.fixed_latency = 0;
    $display("snoop_atomic_rready_held: worst answer %0d cycles after the fill", worst);
    env.finish();
  endtask

  // Reads of a group whose RdShared had GO and data before a cycle
  static function automatic int reads_filled(tb_env env, eng_op reads[$], int history,
                                             longint limit);
    int n = 0;
    foreach (reads[k]) begin
      pin_req r = first_req_from(env, line_of(reads[k].aw.addr), D2hRdShared, history);
      if (r != null && r.time_done >= 0 && r.time_done < limit) n++;
    end
    return n;
  endfunction

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_limits_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "credit_weight_share":      t_credit_weight_share(env);
      "pull_after_go_err":        t_pull_after_go_err(env);
      "snoop_atomic_rready_held": t_snoop_atomic_rready_held(env);
      default:                    found = 0;
    endcase
  endtask
