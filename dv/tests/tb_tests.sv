// -----------------------------------------------------------------------------
// tb_tests.sv : top-level tests and their selection by name
// -----------------------------------------------------------------------------
// The package is named for the project, the file for its folder
/* verilator lint_off DECLFILENAME */
package dh_tb_tests_pkg;
  import dh_pkg::*;
  import dh_tb_pkg::*;

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  task automatic start_up(tb_env env);
    while (env.reset_left != 0 || env.in_reset) env.wait_cycles(1);
    env.wait_cycles(40);
  endtask

  // Line address from bank, set and tag for the built capacity
  function automatic line_addr_t line_at(tb_env env, int bank, int set, int tag);
    return line_addr_t'(tag) * line_addr_t'(env.cfg.bank_sets * NumBanks) +
           line_addr_t'(32'(set * int'(NumBanks) + bank));
  endfunction

  function automatic void expect_count(tb_env env, d2h_req_opcode_e op, int low, int high, string why);
    int seen = env.model.d2h_count.exists(op) ? env.model.d2h_count[op] : 0;
    if (seen < low || seen > high)
      env.model.error($sformatf("%s: %0d %s requests, expected %0d to %0d", why, seen, op.name(), low, high));
  endfunction

  function automatic int count_of(tb_env env, d2h_req_opcode_e op);
    return env.model.d2h_count.exists(op) ? env.model.d2h_count[op] : 0;
  endfunction

  task automatic expect_snoop(tb_env env, host_txn t, mesi_e prior, mesi_e final_state, bit fwd,
                              string why);
    env.wait_txn(t);
    if (t.rsp.prior_state != prior || t.rsp.final_state != final_state || t.rsp.fwd_data != fwd)
      env.model.error($sformatf("%s: %s answered %s->%s fwd %0b, expected %s->%s fwd %0b", why,
                                t.snp_op.name(), mesi_name(t.rsp.prior_state),
                                mesi_name(t.rsp.final_state), t.rsp.fwd_data, mesi_name(prior),
                                mesi_name(final_state), fwd));
  endtask

  // Random traffic on every port over a region whose lines share sets
  function automatic void random_traffic(tb_env env, line_addr_t base, int tags, bit atomics);
    foreach (env.ports[p]) begin
      env.ports[p].gen_mode      = 1;
      env.ports[p].gen_pct       = 40;
      env.ports[p].region_base   = base;
      env.ports[p].group_lines   = 16;
      env.ports[p].group_stride  = env.cfg.bank_sets * NumBanks;
      env.ports[p].region_lines  = 16 * tags;
      env.ports[p].gen_atomics   = atomics;
      env.ports[p].atomic_base   = base + line_addr_t'(40);
      env.ports[p].atomic_lines  = 8;
      env.ports[p].gen_noalloc   = 1;
    end
  endfunction

  function automatic void cpu_traffic(tb_env env, line_addr_t base, int tags);
    env.host.cpu_enable = 1;
    env.host.cpu_base   = base;
    env.host.cpu_lines  = 16;
    env.host.cpu_stride = 1;
    if (tags > 1) begin
      env.host.cpu_lines  = tags;
      env.host.cpu_stride = env.cfg.bank_sets * NumBanks;
    end
  endfunction

  function automatic real percentile(longint values[$], int pct);
    longint sorted[$] = values;
    int     index;
    if (sorted.size() == 0) return 0.0;
    sorted.sort();
    index = (sorted.size() * pct) / 100;
    if (index >= sorted.size()) index = sorted.size() - 1;
    return real'(sorted[index]);
  endfunction

  // ===========================================================================
  // Directed tests
  // ===========================================================================
  task automatic t_smoke_rdshared(tb_env env);
    eng_op      op;
    line_addr_t line = line_at(env, 1, 3, 5);
    start_up(env);
    env.read_line(0, line, 1, op);
    expect_count(env, D2hRdShared, 1, 1, "first read");
    env.read_line(0, line, 1, op);
    env.read_line(1, line, 1, op);
    expect_count(env, D2hRdShared, 1, 1, "read hits");
    env.finish();
  endtask

  task automatic t_go_data_order(tb_env env, int order);
    eng_op ops[$];
    env.cfg.order_mode = order;
    start_up(env);
    for (int i = 0; i < 24; i++) begin
      int    port = i % env.cfg.num_ports;
      eng_op op = env.ports[port].read_line(line_at(env, i % 4, i, 2), 1, axi_id_t'(port * 16 + i % 3));
      env.ports[port].push(op);
      ops.push_back(op);
    end
    foreach (ops[i]) env.wait_op(ops[i]);
    for (int i = 0; i < 8; i++) begin
      eng_op op = env.ports[i % env.cfg.num_ports].write_bytes(line_at(env, i % 4, 40 + i, 3), tb_rand::line(),
                                                            mask_t'(tb_rand::next()), 1, 8'h7);
      env.ports[i % env.cfg.num_ports].push(op);
      ops.push_back(op);
    end
    foreach (ops[i]) env.wait_op(ops[i]);
    expect_count(env, D2hRdShared, 24, 24, "distinct read misses");
    env.finish();
  endtask

  task automatic t_rdown_write(tb_env env);
    eng_op      op;
    line_addr_t line = line_at(env, 2, 7, 9);
    line_addr_t full = line_at(env, 3, 7, 9);
    start_up(env);
    env.write_bytes(0, line, tb_rand::line(), 64'h0000_0000_ffff_0f0f, 1, op);
    expect_count(env, D2hRdOwn, 1, 1, "partial write miss");
    for (int i = 0; i < 6; i++) env.write_bytes(i % 2, line, tb_rand::line(), mask_t'(tb_rand::next()), 1, op);
    env.read_line(2, line, 1, op);
    expect_count(env, D2hRdOwn, 1, 1, "write hits");
    env.write_bytes(1, full, tb_rand::line(), '1, 1, op);
    expect_count(env, D2hRdOwnNoData, 1, 1, "full-line write miss");
    env.write_bytes(1, full, tb_rand::line(), 64'hff00, 1, op);
    env.read_line(3, full, 1, op);
    expect_count(env, D2hRdOwnNoData, 1, 1, "full-line write hit");
    // a read hit on S, then a write upgrades it
    env.read_line(0, line_at(env, 0, 9, 9), 1, op);
    env.write_bytes(0, line_at(env, 0, 9, 9), tb_rand::line(), 64'hf, 1, op);
    expect_count(env, D2hRdOwn, 2, 2, "upgrade from S");
    env.read_line(1, line_at(env, 0, 9, 9), 1, op);
    env.finish();
  endtask

  task automatic t_snoop_each(tb_env env);
    h2d_snp_opcode_e ops[3] = '{SnpData, SnpInv, SnpCur};
    mesi_e           states[4] = '{MesiI, MesiS, MesiE, MesiM};
    int              tag = 20;
    start_up(env);
    // partition 1 reads with RdAny so the host can grant E
    env.set_port_part(1, 1);
    env.set_policy(1, 1, 0);
    env.cfg.allow_rdany = 1;
    env.cfg.rdany_s_pct = 0;
    foreach (states[s]) begin
      foreach (ops[o]) begin
        line_addr_t line = line_at(env, o, s, tag + s * 3 + o);
        eng_op      op;
        host_txn    t;
        mesi_e      expect_final;
        case (states[s])
          MesiS: env.read_line(0, line, 1, op);
          MesiE: env.read_line(1, line, 1, op);
          MesiM: env.write_bytes(0, line, tb_rand::line(), 64'h00ff_0000_0000_00ff, 1, op);
          default: ;
        endcase
        env.wait_cycles(5);
        t = env.host.snoop(line, ops[o]);
        env.model.snoop_final(ops[o], states[s], expect_final);
        expect_snoop(env, t, states[s], expect_final, states[s] == MesiM,
                     $sformatf("snoop on %s line", mesi_name(states[s])));
        env.read_line(2, line, 1, op);
      end
    end
    env.finish();
  endtask

  task automatic t_evict_each(tb_env env);
    eng_op ops[$];
    start_up(env);
    env.set_port_part(1, 1);
    env.set_policy(1, 1, 0);
    env.cfg.allow_rdany = 1;
    env.cfg.rdany_s_pct = 0;
    for (int phase = 0; phase < 3; phase++) begin
      // GO_WritePull, then WritePull and GO-I in either order
      env.cfg.split_pull_pct = (phase == 0) ? 0 : 100;
      env.cfg.clean_pull_pct = (phase == 1) ? 100 : 0;
      for (int i = 0; i < 14; i++) begin
        line_addr_t line = line_at(env, phase, 5, 100 + i);
        eng_op      op;
        if (i % 2 == 0) op = env.ports[1].read_line(line, 1, axi_id_t'(16 + i % 4));
        else op = env.ports[0].write_bytes(line, tb_rand::line(), mask_t'(tb_rand::next()), 1, axi_id_t'(i % 4));
        env.ports[i % 2 == 0 ? 1 : 0].push(op);
        env.wait_op(op);
      end
      for (int i = 0; i < 14; i++) begin
        eng_op op;
        env.read_line(2, line_at(env, phase, 5, 100 + i), 1, op);
      end
    end
    if (count_of(env, D2hDirtyEvict) == 0) env.model.error("no DirtyEvict seen");
    if (count_of(env, D2hCleanEvict) == 0) env.model.error("no CleanEvict seen");
    env.finish();
  endtask

  task automatic t_reset_mid_traffic(tb_env env);
    line_addr_t base = line_at(env, 0, 0, 1);
    start_up(env);
    random_traffic(env, base, 12, 0);
    cpu_traffic(env, base, 1);
    env.wait_cycles(3000);
    for (int round = 0; round < 2; round++) begin
      eng_op first_read;
      eng_op first_write;
      first_read  = env.ports[0].read_line(base + 3, 1, 8'h5);
      first_write = env.ports[1].write_bytes(base + 4, tb_rand::line(), 64'hffff, 1, 8'h15);
      env.after_reset.push_back(first_read);
      env.after_reset.push_back(first_write);
      env.reset_dut(4 + round * 3);
      env.wait_op(first_read);
      env.wait_op(first_write);
      env.wait_cycles(3000);
    end
    env.finish();
  endtask

  task automatic t_random_mixed(tb_env env);
    line_addr_t base = line_at(env, 0, 0, 3);
    int unsigned cycles = 20000;
    void'($value$plusargs("CYCLES=%d", cycles));
    env.cfg.go_i_pct       = 3;
    env.cfg.go_err_pct     = 2;
    env.cfg.go_err_own_pct = 2;
    env.cfg.go_err_wr_pct  = 2;
    env.cfg.go_err_ev_pct  = 1;
    env.cfg.go_m_pct       = 30;
    env.cfg.credit_sparse  = tb_rand::chance(50);
    start_up(env);
    random_traffic(env, base, 12, 1);
    cpu_traffic(env, base, 1);
    env.watchdog_limit = longint'(cycles) * 3 + 100000;
    env.wait_cycles(int'(cycles));
    env.finish();
  endtask

  task automatic t_hit_latency(tb_env env);
    longint worst = 0;
    start_up(env);
    for (int i = 0; i < 8; i++) begin
      eng_op      op;
      line_addr_t line = line_at(env, i % 4, 11 + i, 4);
      env.ports[i].cfg.ready_pct = 100;
      env.read_line(i % env.cfg.num_ports, line, 1, op);
      env.wait_cycles(30);
      env.read_line(i % env.cfg.num_ports, line, 1, op);
      if (op.t_first - op.t_addr > worst) worst = op.t_first - op.t_addr;
      env.wait_cycles(30);
    end
    env.measure("hit_latency", real'(worst));
    env.finish(worst <= 10, $sformatf("idle read hit took %0d cycles", worst));
  endtask

  task automatic t_snoop_after_go_e(tb_env env);
    start_up(env);
    for (int i = 0; i < 6; i++) begin
      line_addr_t line = line_at(env, i % 4, 30 + i, 7);
      line_t      data = tb_rand::line();
      mask_t      mask = 64'h0000_00ff_ff00_00f0;
      eng_op      op;
      host_txn    t;
      // data first, so the GO ends the transaction and the snoop leaves with it
      env.cfg.order_mode          = (i % 2 == 0) ? 2 : 1;
      env.host.snoop_after_go     = 1;
      env.host.snoop_after_go_op  = (i < 4) ? SnpInv : SnpData;
      op = env.ports[0].write_bytes(line, data, mask, 1, 8'h3);
      env.ports[0].push(op);
      env.wait_op(op);
      env.wait_cycles(10);
      t = env.host.snoop_after_go_txn;
      if (t == null) begin
        env.model.error("no snoop followed the GO");
      end else begin
        expect_snoop(env, t, MesiM, (i < 4) ? MesiI : MesiS, 1, "snoop right after GO-E");
        for (int b = 0; b < 64; b++)
          if (mask[b] && env.host.get_line(line).mem[b*8+:8] !== data[b*8+:8])
            env.model.error($sformatf("line 0x%0h byte %0d: forwarded data lacks the pending write", line, b));
      end
      env.read_line(1, line, 1, op);
    end
    env.finish();
  endtask

  task automatic t_snoop_evict_before_pull(tb_env env);
    int      caught = 0;
    start_up(env);
    env.host.hold_evict_cycles = 400;
    for (int round = 0; round < 3; round++) begin
      eng_op ops[$];
      for (int i = 0; i < 12; i++) begin
        line_addr_t line = line_at(env, round, 9, 200 + i);
        eng_op      op = env.ports[i % 4].write_bytes(line, tb_rand::line(), mask_t'(tb_rand::next()), 1,
                                                     axi_id_t'(i % 4 * 16 + 2));
        env.ports[i % 4].push(op);
        env.wait_op(op);
      end
      // snoop every line now waiting in the eviction buffer for its pull
      env.wait_cycles(20);
      for (int i = 0; i < 12; i++) begin
        line_addr_t line = line_at(env, round, 9, 200 + i);
        if (env.model.dev.exists(line) && env.model.dev[line].ev_live && !env.model.dev[line].ev_go) begin
          host_txn t;
          if (round == 1) t = env.host.cpu_op(TxnCpuRead, line, '0, '0);
          else t = env.host.cpu_op(TxnCpuWrite, line, tb_rand::line(), 64'hf0);
          env.wait_txn(t, 2000);
          if (t.rsp.prior_state != MesiM || !t.rsp.fwd_data)
            env.model.error($sformatf("line 0x%0h in the eviction buffer answered %s fwd %0b", line,
                                      mesi_name(t.rsp.prior_state), t.rsp.fwd_data));
          caught++;
        end
      end
      env.wait_quiet();
      for (int i = 0; i < 12; i++) begin
        eng_op op;
        env.read_line(5, line_at(env, round, 9, 200 + i), 1, op);
      end
    end
    if (caught == 0) env.model.error("no snoop reached a line in the eviction buffer");
    env.finish();
  endtask

  task automatic t_go_err_rdown_write(tb_env env);
    eng_op      op;
    line_addr_t line = line_at(env, 1, 12, 6);
    start_up(env);
    // partial write miss
    env.host.forced_go_valid = 1;
    env.host.forced_go       = GoErr;
    env.write_bytes(0, line, tb_rand::line(), 64'h0f0f, 1, op);
    if (op.bresp != AxiRespSlvErr) env.model.error($sformatf("write with GO-Err answered %s", op.bresp.name()));
    env.read_line(1, line, 1, op);
    // full-line write miss
    env.host.forced_go_valid = 1;
    env.host.forced_go       = GoErr;
    env.write_bytes(0, line_at(env, 2, 12, 6), tb_rand::line(), '1, 1, op);
    if (op.bresp != AxiRespSlvErr) env.model.error($sformatf("full write with GO-Err answered %s", op.bresp.name()));
    env.read_line(1, line_at(env, 2, 12, 6), 1, op);
    // upgrade from S
    env.host.forced_go_valid = 1;
    env.host.forced_go       = GoErr;
    env.write_bytes(0, line, tb_rand::line(), 64'hff00_0000, 1, op);
    if (op.bresp != AxiRespSlvErr) env.model.error($sformatf("upgrade with GO-Err answered %s", op.bresp.name()));
    env.read_line(2, line, 1, op);
    expect_count(env, D2hRdShared, 3, 3, "reads after GO-Err refetch");
    // atomic
    env.host.forced_go_valid = 1;
    env.host.forced_go       = GoErr;
    op = env.ports[3].atomic(paddr_of(line_at(env, 3, 12, 6)) + 8, 6'b100000, 3, 64'd5, '0, 8'h90);
    env.ports[3].push(op);
    env.wait_op(op);
    if (op.bresp != AxiRespSlvErr) env.model.error($sformatf("atomic with GO-Err answered %s", op.bresp.name()));
    env.read_line(1, line_at(env, 3, 12, 6), 1, op);
    // a write that follows a failed one is served normally
    env.write_bytes(0, line, tb_rand::line(), 64'h0f0f, 1, op);
    if (op.bresp != AxiRespOkay) env.model.error($sformatf("write after GO-Err answered %s", op.bresp.name()));
    env.read_line(1, line, 1, op);
    env.finish();
  endtask

  task automatic t_false_sharing(tb_env env);
    line_addr_t line = line_at(env, 2, 21, 8);
    int         rounds = 60;
    start_up(env);
    env.host.cpu_enable     = 1;
    env.host.cpu_base       = line;
    env.host.cpu_lines      = 1;
    env.host.cpu_mask_limit = 64'hffff_ffff_0000_0000;
    env.host.cpu_write_pct  = 80;
    env.cfg.cpu_max_ops     = 1;
    env.cfg.cpu_gap_max     = 30;
    for (int i = 0; i < rounds; i++) begin
      eng_op op = env.ports[i % 2].write_bytes(line, tb_rand::line(), mask_t'(tb_rand::next()) & 64'hffff_ffff,
                                               1, axi_id_t'(i % 2 * 16 + 4));
      env.ports[i % 2].push(op);
      env.wait_op(op);
      env.wait_cycles(int'(tb_rand::below(30)));
      if (i % 5 == 0) begin
        op = env.ports[2].read_line(line, 1, 8'h25);
        env.ports[2].push(op);
      end
    end
    if (count_of(env, D2hRdOwn) < rounds / 4)
      env.model.error($sformatf("only %0d RdOwn in the ping-pong", count_of(env, D2hRdOwn)));
    env.finish();
  endtask

  task automatic t_quota_snoops(tb_env env);
    line_addr_t base = line_at(env, 0, 0, 30);
    start_up(env);
    env.set_trackers(0, 0, 4);
    random_traffic(env, base, 12, 0);
    cpu_traffic(env, base, 1);
    env.cfg.cpu_max_ops = 6;
    env.cfg.cpu_gap_max = 8;
    env.wait_cycles(15000);
    env.stop_traffic();
    env.wait_quiet();
    env.measure("quota_snoops", real'(env.model.max_snoop_latency()));
    env.finish(env.model.max_snoop_latency() <= 40,
               $sformatf("snoop answered after %0d cycles", env.model.max_snoop_latency()));
  endtask

  // ===========================================================================
  // Measured runs
  // ===========================================================================
  task automatic fixed_host(tb_env env);
    env.cfg.fixed_latency    = 1;
    env.cfg.fixed_lat        = 144;
    env.cfg.d2h_init_credits = 64;
    env.cfg.valid_gap_max    = 0;
    env.cfg.ready_pct        = 100;
  endtask

  task automatic t_tracker_loop(tb_env env);
    real sum = 0.0;
    int  n = 0;
    fixed_host(env);
    env.cfg.max_reads = 16;
    start_up(env);
    env.set_trackers(0, 0, 1);
    env.ports[0].gen_mode      = 2;
    env.ports[0].gen_pct       = 100;
    env.ports[0].region_base   = line_addr_t'(46'h10_0000);
    env.ports[0].stream_stride = 1;
    env.wait_cycles(4000);
    env.stop_traffic();
    for (int i = 4; i < env.model.req_times.size(); i++) begin
      sum += real'(env.model.req_times[i] - env.model.req_times[i-1]);
      n++;
    end
    env.measure("tracker_loop", n > 0 ? sum / n : 0.0);
    env.finish(n > 4 && sum / n <= 154.0, $sformatf("loop of %0.1f cycles over %0d requests", n > 0 ? sum / n : 0.0, n));
  endtask

  task automatic t_a1_stream(tb_env env);
    longint from;
    longint to;
    int     lines = 0;
    real    rate;
    fixed_host(env);
    env.cfg.max_reads = 32;
    start_up(env);
    foreach (env.ports[p]) begin
      env.ports[p].gen_mode      = 2;
      env.ports[p].gen_pct       = 100;
      env.ports[p].region_base   = line_addr_t'(46'h100_0000) + line_addr_t'(p) * line_addr_t'(46'h10_0000);
      env.ports[p].stream_stride = 1;
    end
    env.wait_cycles(3000);
    from = env.cycle;
    env.wait_cycles(10000);
    to = env.cycle;
    foreach (env.host.data_window[i])
      if (env.host.data_window[i] >= from && env.host.data_window[i] < to) lines++;
    rate = real'(lines) / real'(to - from);
    env.measure("a1_stream", rate);
    env.finish(rate >= 0.8, $sformatf("%0.3f H2D data lines per cycle", rate));
  endtask

  task automatic t_a2_snoop_latency(tb_env env);
    line_addr_t base = line_at(env, 0, 0, 50);
    real        worst;
    env.cfg.d2h_init_credits = 64;
    env.cfg.lat_min = 40;
    env.cfg.lat_max = 200;
    env.cfg.max_reads  = 32;
    env.cfg.max_writes = 16;
    env.cfg.valid_gap_max = 0;
    start_up(env);
    random_traffic(env, base, 48, 0);
    foreach (env.ports[p]) env.ports[p].gen_pct = 100;
    cpu_traffic(env, base, 1);
    env.host.cpu_lines  = 16 * 48;
    env.cfg.cpu_max_ops = 8;
    env.cfg.cpu_gap_max = 6;
    // the host CPU walks the same region, so it meets pending fills and evictions
    env.host.cpu_stride = 1;
    env.wait_cycles(20000);
    env.stop_traffic();
    env.wait_quiet();
    worst = real'(env.model.max_snoop_latency());
    env.measure("a2_snoop_latency", worst);
    env.finish(worst <= 40.0, $sformatf("a snoop took %0.0f cycles", worst));
  endtask

  task automatic b_window(tb_env env, int cycles, output real p99, output real rate);
    longint lat[$];
    longint done_before = 0;
    longint done_after = 0;
    for (int p = 6; p < 8; p++) begin
      env.ports[p].latency.delete();
      env.ports[p].keep_latency = 1;
      done_before += env.ports[p].reads_done;
    end
    env.wait_cycles(cycles);
    for (int p = 6; p < 8; p++) begin
      env.ports[p].keep_latency = 0;
      foreach (env.ports[p].latency[i]) lat.push_back(env.ports[p].latency[i]);
      done_after += env.ports[p].reads_done;
    end
    p99  = percentile(lat, 99);
    rate = real'(done_after - done_before) / real'(cycles);
  endtask

  task automatic t_a3_isolation(tb_env env);
    real p99_alone;
    real rate_alone;
    real p99_shared;
    real rate_shared;
    real worst;
    line_addr_t b_base = line_addr_t'(46'h200_0000);
    line_addr_t pong = line_at(env, 1, 17, 70);
    if (env.cfg.num_ports < 8) begin
      $display("a3_isolation needs eight ports");
      env.finish(0, "built with fewer than eight ports");
    end
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.max_reads     = 8;
    start_up(env);
    for (int p = 0; p < 6; p++) env.set_port_part(p, 0);
    env.set_port_part(6, 1);
    env.set_port_part(7, 1);
    env.set_way_mask(0, 8'h0f);
    env.set_way_mask(1, 8'hf0);

    // warm B's lines, then B alone
    for (int i = 0; i < 16; i++) begin
      eng_op op;
      env.read_line(6 + i % 2, b_base + line_addr_t'(i), 1, op);
    end
    for (int p = 6; p < 8; p++) begin
      env.ports[p].gen_mode      = 3;
      env.ports[p].gen_pct       = 100;
      env.ports[p].region_base   = b_base;
      env.ports[p].region_lines  = 16;
      env.ports[p].stream_stride = 1;
    end
    env.wait_cycles(1000);
    b_window(env, 8000, p99_alone, rate_alone);

    // A: streaming misses and the false-sharing ping-pong with the host CPU
    for (int p = 0; p < 4; p++) begin
      env.ports[p].gen_mode      = 2;
      env.ports[p].gen_pct       = 100;
      env.ports[p].region_base   = line_addr_t'(46'h300_0000) + line_addr_t'(p) * line_addr_t'(46'h10_0000);
      env.ports[p].stream_stride = 1;
    end
    for (int p = 4; p < 6; p++) begin
      env.ports[p].gen_mode      = 4;
      env.ports[p].gen_pct       = 30;
      env.ports[p].region_base   = pong;
      env.ports[p].region_lines  = 2;
      env.ports[p].stream_stride = 1;
    end
    env.host.cpu_enable     = 1;
    env.host.cpu_base       = pong;
    env.host.cpu_lines      = 2;
    env.host.cpu_stride     = 1;
    env.host.cpu_mask_limit = 64'hffff_0000_ffff_0000;
    env.host.cpu_write_pct  = 80;
    env.wait_cycles(1000);
    b_window(env, 8000, p99_shared, rate_shared);

    worst = (p99_shared / p99_alone - 1.0) * 100.0;
    if ((1.0 - rate_shared / rate_alone) * 100.0 > worst) worst = (1.0 - rate_shared / rate_alone) * 100.0;
    $display("a3: B alone p99 %0.1f cycles, %0.4f reads per cycle; shared p99 %0.1f, %0.4f", p99_alone,
             rate_alone, p99_shared, rate_shared);
    env.measure("a3_isolation", worst);
    env.finish(worst <= 10.0, $sformatf("partition B slowed by %0.1f%%", worst));
  endtask

  task automatic a4_phase(tb_env env, int ports, logic [7:0] weights[8], bit hits, int cycles,
                          ref real worst);
    longint start_count[8];
    longint counts[8];
    real    total = 0.0;
    real    weight_sum = 0.0;
    env.set_weights(weights);
    for (int p = 0; p < ports; p++) begin
      env.ports[p].gen_pct       = 100;
      env.ports[p].stream_stride = 1;
      if (hits) begin
        env.ports[p].gen_mode      = 4;
        env.ports[p].region_base   = line_at(env, 0, 0, 90);
        env.ports[p].region_lines  = 32;
        env.ports[p].stream_stride = NumBanks;
      end else begin
        env.ports[p].gen_mode    = 2;
        env.ports[p].region_base = line_addr_t'(46'h400_0000) + line_addr_t'(p) * line_addr_t'(46'h10_0000) +
                                   line_addr_t'(env.ports[p].region_lines);
      end
    end
    env.wait_cycles(2000);
    for (int p = 0; p < ports; p++) start_count[p] = env.ports[p].lines_done;
    env.wait_cycles(cycles);
    for (int p = 0; p < ports; p++) begin
      counts[p] = env.ports[p].lines_done - start_count[p];
      total += real'(counts[p]);
      weight_sum += real'(weights[p]);
    end
    for (int p = 0; p < ports; p++) begin
      real share = total * real'(weights[p]) / weight_sum;
      real dev = (real'(counts[p]) - share) / share * 100.0;
      if (dev < 0) dev = -dev;
      $display("a4 %s ports %0d: port %0d weight %0d completions %0d share %0.1f deviation %0.2f%%",
               hits ? "hits" : "misses", ports, p, weights[p], counts[p], share, dev);
      if (dev > worst) worst = dev;
    end
    env.stop_traffic();
    env.wait_quiet(100000);
  endtask

  task automatic t_a4_fairness(tb_env env);
    logic [7:0]  equal[8] = '{8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    logic [7:0]  ratio[8] = '{8'd4, 8'd2, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    real         worst = 0.0;
    int unsigned window = 200000;
    void'($value$plusargs("A4_WINDOW=%d", window));
    env.cfg.valid_gap_max  = 0;
    env.cfg.ready_pct      = 100;
    env.cfg.max_reads      = 32;
    env.cfg.max_writes     = 16;
    env.cfg.fixed_latency  = 1;
    env.cfg.fixed_lat      = 144;
    env.cfg.d2h_init_credits = 64;
    env.watchdog_limit     = longint'(window) * 5 + 200000;
    env.hang_limit         = 50000;
    start_up(env);
    env.set_trackers(0, 0, 48);
    // warm the write-hit lines of bank 0
    for (int i = 0; i < 32; i++) begin
      eng_op op;
      env.write_bytes(0, line_at(env, 0, 0, 90) + line_addr_t'(i * NumBanks), tb_rand::line(), '1, 1, op);
    end
    a4_phase(env, env.cfg.num_ports, equal, 0, int'(window), worst);
    a4_phase(env, 4, ratio, 0, int'(window), worst);
    a4_phase(env, env.cfg.num_ports, equal, 1, int'(window), worst);
    a4_phase(env, 4, ratio, 1, int'(window), worst);
    env.measure("a4_fairness", worst);
    env.finish(worst <= 5.0, $sformatf("a port was %0.2f%% off its share", worst));
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  task automatic run_test(string name, tb_env env);
    case (name)
      "smoke_rdshared":          t_smoke_rdshared(env);
      "go_before_data":          t_go_data_order(env, 1);
      "data_before_go":          t_go_data_order(env, 2);
      "rdown_write":             t_rdown_write(env);
      "snoop_each":              t_snoop_each(env);
      "evict_each":              t_evict_each(env);
      "reset_mid_traffic":       t_reset_mid_traffic(env);
      "random_mixed":            t_random_mixed(env);
      "hit_latency":             t_hit_latency(env);
      "snoop_after_go_e":        t_snoop_after_go_e(env);
      "snoop_evict_before_pull": t_snoop_evict_before_pull(env);
      "go_err_rdown_write":      t_go_err_rdown_write(env);
      "false_sharing":           t_false_sharing(env);
      "quota_snoops":            t_quota_snoops(env);
      "tracker_loop":            t_tracker_loop(env);
      "a1_stream":               t_a1_stream(env);
      "a2_snoop_latency":        t_a2_snoop_latency(env);
      "a3_isolation":            t_a3_isolation(env);
      "a4_fairness":             t_a4_fairness(env);
      default:                   $fatal(1, "unknown test %s", name);
    endcase
  endtask

endpackage
