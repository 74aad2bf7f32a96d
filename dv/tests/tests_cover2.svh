// -----------------------------------------------------------------------------
// tests_cover2.svh : tests for cover points the other tests miss
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Counters of every partition
  // ===========================================================================
  // Each partition in turn takes read misses and hits, a snoop on a line it
  // wrote, evictions from a one-way mask and tracker-full cycles behind a
  // one-tracker cap. Only one partition has traffic at a time, so every
  // counter of every partition has one exact expected value.
  static task automatic t_counters_each(tb_env env);
    longint expect_value[8][5];
    longint full_low[8];
    longint full_high[8];
    string  kinds[5] = '{"hits", "misses", "snoops", "evictions", "tracker-full cycles"};
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = 40;
    start_up(env);
    foreach (expect_value[n, k]) expect_value[n][k] = 0;

    for (int n = 0; n < int'(env.cfg.num_partitions); n++) begin
      int         port = port_of(env, n);
      int         tag = 300 + 16 * n;
      line_addr_t owned = line_at(env, n % 4, 2, tag);
      eng_op      op;
      eng_op      ops[$];
      longint     from;
      host_txn    t;
      env.set_port_part(port, n);

      // read misses, then hits
      for (int i = 0; i < 2; i++) env.read_line(port, line_at(env, i % 4, 1, tag + i), 1, op);
      for (int i = 0; i < 2; i++) env.read_line(port, line_at(env, i % 4, 1, tag + i), 1, op);
      expect_value[n][CountMisses] += 2;
      expect_value[n][CountHits] += 2;

      // a snoop on a line the partition wrote
      env.write_bytes(port, owned, tb_rand::line(), 64'hff, 1, op);
      t = env.host.snoop(owned, SnpData);
      env.wait_txn(t);
      expect_value[n][CountMisses] += 1;
      expect_value[n][CountSnoops] += 1;

      // three writes through one way of one set evict two lines
      env.set_way_mask(n, 8'h01);
      for (int i = 0; i < 3; i++)
      env.write_bytes(port, line_at(env, 1, 8 + n, tag + i), tb_rand::line(), 64'hf0, 1, op);
      env.set_way_mask(n, 8'hff);
      expect_value[n][CountMisses] += 3;
      expect_value[n][CountEvictions] += 2;

      // four reads behind a one-tracker cap
      env.set_trackers(n, 0, 1);
      from = env.cycle;
      for (int i = 0; i < 4; i++) begin
        op =
            env.port_agent(port).read_line(line_at(env, i % 4, 4, tag + i), 1, axi_id_t'('h70 + i));
        env.port_agent(port).push(op);
        ops.push_back(op);
      end
      foreach (ops[i]) env.wait_op(ops[i]);
      full_high[n] = env.cycle - from;
      full_low[n]  = 3 * longint'(env.cfg.fixed_lat);
      env.set_trackers(n, 0, int'(env.cfg.num_trackers));
      expect_value[n][CountMisses] += 4;
      env.wait_quiet();
      env.wait_cycles(20);
    end

    for (int n = 0; n < int'(env.cfg.num_partitions); n++) begin
      for (int k = 0; k < 5; k++) begin
        longint value;
        env.read_counter(n, k, value);
        if (k == CountFull) begin
          if (value < full_low[n] || value > full_high[n])
            env.model.error($sformatf(
                            "partition %0d tracker-full cycles %0d, expected %0d to %0d",
                            n,
                            value,
                            full_low[n],
                            full_high[n]
                            ));
        end else if (value != expect_value[n][k]) begin
          env.model.error(
              $sformatf(
              "partition %0d %s counter %0d, expected %0d", n, kinds[k], value, expect_value[n][k]
              ));
        end
      end
    end
    env.finish();
  endtask

  // ===========================================================================
  // Snoops on trackers and eviction entries
  // ===========================================================================
  static function automatic pin_req live_on(tb_env env, line_addr_t line, bit eviction);
    foreach (env.model.reqs[c])
    if (env.model.reqs[c].req.addr == line &&
          (env.model.reqs[c].req.opcode inside {D2hDirtyEvict, D2hCleanEvict}) == eviction)
      return env.model.reqs[c];
    return null;
  endfunction

  // Snoops sent at once, past the host's line queue, while the line's tracker
  // waits for its GO, while it waits for data after its GO, and while its
  // eviction entry waits to send the data it was pulled for
  static task automatic t_snoop_states(tb_env env);
    h2d_snp_opcode_e ops[3] = '{SnpData, SnpInv, SnpCur};
    int              caught[3] = '{0, 0, 0};
    longint          start;
    env.cfg.d2h_init_credits = 4;
    start_up(env);

    // tracker before its GO, with the read request held at the host
    env.host.hold_shared_cycles = 150;
    foreach (ops[o]) begin
      line_addr_t line = line_at(env, o, 20, 400 + o);
      eng_op      op = env.port_agent(0).read_line(line, 1, axi_id_t'('h40 + o));
      host_txn    t;
      env.port_agent(0).push(op);
      while (live_on(env, line, 0) == null) env.wait_cycles(1);
      t = env.host.snoop_now(line, ops[o]);
      env.wait_op(op);
      env.wait_txn(t);
      expect_resp(env, op, AxiRespOkay, "read with a snoop before its GO");
    end
    env.host.hold_shared_cycles = 0;

    // tracker after its GO, with the RdOwn data held
    env.cfg.order_mode            = 1;
    env.host.hold_own_data_cycles = 150;
    foreach (ops[o]) begin
      line_addr_t line = line_at(env, o, 21, 410 + o);
      eng_op      op = env.port_agent(1).write_bytes(line, tb_rand::line(), 64'h00ff_00ff, 1, axi_id_t'('h48 + o));
      pin_req     r;
      host_txn    t;
      env.port_agent(1).push(op);
      do begin
        env.wait_cycles(1);
        r = live_on(env, line, 0);
      end while (r == null || !r.go_seen);
      t = env.host.snoop_now(line, ops[o]);
      env.wait_op(op);
      env.wait_txn(t);
      expect_resp(env, op, AxiRespOkay, "write with a snoop after its GO");
    end
    env.cfg.order_mode            = 0;
    env.host.hold_own_data_cycles = 0;

    // eviction entries answered GO_WritePull whose data waits for a withheld
    // D2H Data credit. A snoop between a WritePull and its GO would overtake
    // a GO the host has decided, which the host never does.
    env.cfg.split_pull_pct  = 0;
    env.host.hold_credit[2] = 1;
    env.set_way_mask(0, 8'h01);
    for (int i = 0; i < 60 && (caught[0] == 0 || caught[1] == 0 || caught[2] == 0); i++) begin
      line_addr_t victim = line_at(env, 2, 22, 420 + i - 1);
      eng_op      op = env.port_agent(2).write_bytes(line_at(env, 2, 22, 420 + i), tb_rand::line(), 64'hff, 1,
                                                     8'h50);
      env.port_agent(2).push(op);
      env.wait_op(op);
      start = env.cycle;
      while (i > 0 && env.cycle - start < 300) begin
        pin_req r = live_on(env, victim, 1);
        int     o = (caught[0] == 0) ? 0 : ((caught[1] == 0) ? 1 : 2);
        if (r != null && r.go_seen && r.pull_seen && !r.pull_data_seen && !env.model.snoop_pending(
                victim
            )) begin
          void'(env.host.snoop_now(victim, ops[o]));
          caught[o]++;
          env.wait_cycles(20);
          break;
        end
        env.wait_cycles(1);
      end
      // the four credits come back only after a catch, so every fifth pull waits
      if (env.cycle - start < 300) begin
        env.host.hold_credit[2] = 0;
        env.wait_cycles(30);
        env.host.hold_credit[2] = 1;
      end
    end
    env.host.hold_credit[2] = 0;
    env.set_way_mask(0, 8'hff);
    env.cfg.split_pull_pct = 50;
    $display("%s: %0d, %0d and %0d snoops on pulled eviction entries", env.test_name, caught[0],
             caught[1], caught[2]);
    env.finish(caught[0] > 0 && caught[1] > 0 && caught[2] > 0,
               "no eviction entry was caught after its pull");
  endtask

  // ===========================================================================
  // AtomicSwap and AtomicCompare on written lines
  // ===========================================================================
  static task automatic t_atomics_on_m(tb_env env);
    logic [5:0] atops[2] = '{6'b110000, 6'b110001};
    start_up(env);
    for (int i = 0; i < 8; i++) begin
      line_addr_t            line = line_at(env, i % 4, 12 + i, 430);
      int                    size = 2 + i % 2;
      logic [PaddrWidth-1:0] addr = paddr_of(line) + PaddrWidth'(32'(8 * (i % 4)));
      logic [127:0]          operand = {tb_rand::next(), tb_rand::next()};
      line_t                 value;
      eng_op                 op;
      env.write_bytes(0, line, tb_rand::line(), '1, 1, op);
      // compare equal on every other try
      if (i % 4 >= 2 && env.model.current(line, value))
        for (int k = 0; k < (1 << size) / 2; k++) operand[k*8+:8] = value[(int'(addr[5:0])+k)*8+:8];
      op = env.port_agent(1).atomic(addr, atops[i%2], size, operand,
                                    {tb_rand::next(), tb_rand::next()}, axi_id_t'('h88 + i));
      run_op(env, 1, op);
      expect_resp(env, op, AxiRespOkay, "atomic on a written line");
      if (reqs_any(env, line, 0) != 1)
        env.model.error($sformatf("%s: atomic on an M line went to the host", op.name()));
      env.read_line(2, line, 1, op);
    end
    env.finish();
  endtask

  // ===========================================================================
  // Host protocol errors not met elsewhere
  // ===========================================================================
  localparam logic [2:0] ProtoGoStateCode = 3'd2;
  localparam logic [2:0] ProtoDataIdleCode = 3'd3;

  // A GO for an idle eviction entry, a WritePull for RdShared and RdCurr
  // trackers before their answer and for an RdOwn tracker after its GO, a
  // GO_WritePull with a state a write tracker does not allow, and a response
  // error and a data error in one cycle. The block is reset before each case,
  // so the log holds that case's error and the count starts from zero.
  static task automatic t_proto_more(tb_env env);
    line_addr_t  read_target = line_at(env, 1, 36, 1360);
    line_addr_t  write_target = line_at(env, 2, 36, 1360);
    eng_op       op;
    pin_req      r;
    cqid_t       cqid;
    h2d_rsp_t    rsp = '0;
    h2d_data_t   data = '0;
    logic [31:0] value;
    logic [31:0] log_rsp;
    logic [31:0] log_data;
    start_up(env);
    env.csr_write(CoverRegIrqEnable, 32'h1 << CoverIrqProto);

    send_raw_rsp(env, H2dGo, GoI, evict_cqid(4));
    expect_proto(env, proto_err_e'(ProtoGoIdleCode), evict_cqid(4),
                 "GO for an idle eviction entry");

    // host answers held back, so the trackers stay live for the raw messages
    fresh_epoch(env);
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = 300;
    op = env.port_agent(0).read_line(read_target, 1, 8'h21);
    env.port_agent(0).push(op);
    wait_request(env, read_target, D2hRdShared, r);
    cqid = r.req.cqid;
    send_raw_rsp(env, H2dWritePull, GoI, cqid);
    env.wait_op(op);
    expect_resp(env, op, AxiRespOkay, "read beside a WritePull for its tracker");
    expect_proto(env, proto_err_e'(ProtoPullReadCode), cqid, "WritePull for a read tracker");

    fresh_epoch(env);
    op = env.port_agent(3).read_line(read_target + line_addr_t'(2 * NumBanks), 0, 8'h24);
    env.port_agent(3).push(op);
    wait_request(env, read_target + line_addr_t'(2 * NumBanks), D2hRdCurr, r);
    cqid = r.req.cqid;
    send_raw_rsp(env, H2dWritePull, GoI, cqid);
    env.wait_op(op);
    expect_resp(env, op, AxiRespOkay, "RdCurr read beside a WritePull for its tracker");
    expect_proto(env, proto_err_e'(ProtoPullReadCode), cqid, "WritePull for an RdCurr tracker");
    env.cfg.fixed_latency = 0;

    // the same after the GO of an RdOwn whose data is held
    fresh_epoch(env);
    env.cfg.order_mode            = 1;
    env.host.hold_own_data_cycles = 300;
    op = env.port_agent(2).write_bytes(read_target + line_addr_t'(NumBanks), tb_rand::line(), 64'hff, 1, 8'h23);
    env.port_agent(2).push(op);
    wait_request(env, read_target + line_addr_t'(NumBanks), D2hRdOwn, r);
    while (!r.go_seen) env.wait_cycles(1);
    cqid = r.req.cqid;
    send_raw_rsp(env, H2dWritePull, GoI, cqid);
    env.wait_op(op);
    expect_resp(env, op, AxiRespOkay, "RdOwn write beside a WritePull for its tracker");
    expect_proto(env, proto_err_e'(ProtoPullReadCode), cqid,
                 "WritePull for an RdOwn tracker after its GO");
    env.cfg.order_mode            = 0;
    env.host.hold_own_data_cycles = 0;

    fresh_epoch(env);
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = 300;
    op = env.port_agent(1).write_bytes(write_target, tb_rand::line(), '1, 0, 8'h22);
    env.port_agent(1).push(op);
    wait_request(env, write_target, D2hItoMWr, r);
    cqid = r.req.cqid;
    send_raw_rsp(env, H2dGoWritePull, GoE, cqid);
    env.wait_op(op);
    expect_resp(env, op, AxiRespOkay, "write beside a GO_WritePull with GO-E");
    expect_proto(env, proto_err_e'(ProtoGoStateCode), cqid, "GO_WritePull with GO-E for ItoMWr");
    env.cfg.fixed_latency = 0;

    // A response error and a data error leave the host in one cycle. Both are
    // counted, and the log holds one of them, as the order of two errors of
    // one cycle is not specified.
    fresh_epoch(env);
    rsp.opcode = H2dGo;
    rsp.state  = GoS;
    rsp.cqid   = tracker_cqid(9);
    data.cqid  = tracker_cqid(11);
    env.host.raw_rsp_q.push_back(rsp);
    env.host.raw_data_q.push_back(data);
    while (env.host.raw_rsp_q.size() > 0 || env.host.raw_data_q.size() > 0) env.wait_cycles(1);
    env.wait_cycles(20);
    expect_reg(env, CoverRegProtoCount, 32'd2, "PROTO_ERR_COUNT after two errors in one cycle");
    log_rsp  = {1'b1, 3'd0, tracker_cqid(9), 13'd0, ProtoGoIdleCode};
    log_data = {1'b1, 3'd0, tracker_cqid(11), 13'd0, ProtoDataIdleCode};
    env.csr_read(CoverRegProtoLog, value);
    if (value !== log_rsp && value !== log_data)
      env.model.error($sformatf(
                      "PROTO_ERR_LOG after two errors in one cycle reads 0x%08h, expected 0x%08h or 0x%08h",
                      value,
                      log_rsp,
                      log_data
                      ));
    env.csr_read(CoverRegIrqStatus, value);
    if (!value[CoverIrqProto])
      env.model.error("two errors in one cycle: IRQ_STATUS protocol bit not set");

    env.read_line(2, read_target, 1, op);
    env.read_line(3, write_target, 1, op);
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_cover2_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "counters_each": t_counters_each(env);
      "snoop_states":  t_snoop_states(env);
      "atomics_on_m":  t_atomics_on_m(env);
      "proto_more":    t_proto_more(env);
      default:         found = 0;
    endcase
  endtask
