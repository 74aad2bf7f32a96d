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
      expect_value[n][CountHits]   += 2;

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
      expect_value[n][CountMisses]    += 3;
      expect_value[n][CountEvictions] += 2;

      // four reads behind a one-tracker cap
      env.set_trackers(n, 0, 1);
      from = env.cycle;
      for (int i = 0; i < 4; i++) begin
        op = env.port_agent(port).read_line(line_at(env, i % 4, 4, tag + i), 1, axi_id_t'('h70 + i));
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
            env.model.error($sformatf("partition %0d tracker-full cycles %0d, expected %0d to %0d", n, value,
                                      full_low[n], full_high[n]));
        end else if (value != expect_value[n][k]) begin
          env.model.error($sformatf("partition %0d %s counter %0d, expected %0d", n, kinds[k], value,
                                    expect_value[n][k]));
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
  // eviction entry has been pulled but not yet answered GO
  static task automatic t_snoop_states(tb_env env);
    h2d_snp_opcode_e ops[3] = '{SnpData, SnpInv, SnpCur};
    int              caught[3] = '{0, 0, 0};
    longint          start;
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

    // eviction entries pulled ahead of their GO: one-way writes to one set
    env.cfg.split_pull_pct = 100;
    env.set_way_mask(0, 8'h01);
    start = env.cycle;
    for (int i = 0; i < 60 && (caught[0] == 0 || caught[1] == 0 || caught[2] == 0); i++) begin
      eng_op op = env.port_agent(2).write_bytes(line_at(env, 2, 22, 420 + i), tb_rand::line(), 64'hff, 1, 8'h50);
      env.port_agent(2).push(op);
      while (!op.done) begin
        foreach (env.model.reqs[c]) begin
          pin_req r = env.model.reqs[c];
          int     o = (caught[0] == 0) ? 0 : ((caught[1] == 0) ? 1 : 2);
          if (r.req.opcode == D2hDirtyEvict && r.pull_seen && !r.go_seen && !env.model.snoop_pending(r.req.addr)) begin
            void'(env.host.snoop_now(r.req.addr, ops[o]));
            caught[o]++;
            break;
          end
        end
        env.wait_cycles(1);
      end
    end
    env.set_way_mask(0, 8'hff);
    env.cfg.split_pull_pct = 50;
    $display("%s: %0d, %0d and %0d snoops on pulled eviction entries", env.test_name, caught[0], caught[1],
             caught[2]);
    env.finish(caught[0] > 0 && caught[1] > 0 && caught[2] > 0, "no eviction entry was caught between pull and GO");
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
        for (int k = 0; k < (1 << size) / 2; k++) operand[k*8+:8] = value[(int'(addr[5:0]) + k)*8+:8];
      op = env.port_agent(1).atomic(addr, atops[i % 2], size, operand, {tb_rand::next(), tb_rand::next()},
                                    axi_id_t'('h88 + i));
      run_op(env, 1, op);
      expect_resp(env, op, AxiRespOkay, "atomic on a written line");
      if (reqs_any(env, line, 0) != 1)
        env.model.error($sformatf("%s: atomic on an M line went to the host", op.name()));
      env.read_line(2, line, 1, op);
    end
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
      default:         found = 0;
    endcase
  endtask
