// -----------------------------------------------------------------------------
// tb_tests.sv : top-level tests and their selection by name
// -----------------------------------------------------------------------------
// The package is named for the project, the file for its folder
/* verilator lint_off DECLFILENAME */
package dh_tb_tests_pkg;
  import dh_pkg::*;
  import dh_tb_pkg::*;

  // Tests are static methods so that Verilator emits each as its own function.
  // As package tasks they were inlined into one coroutine of about 60,000 lines,
  // whose compile took most of the testbench build.
  class tb_tests;

    // ===========================================================================
    // Shared steps
    // ===========================================================================
    static task automatic start_up(tb_env env);
      while (env.reset_left != 0 || env.in_reset) env.wait_cycles(1);
      env.wait_cycles(40);
    endtask

    // Seed of the run, as tb_top reads it
    static function automatic int test_seed();
      int seed;
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      return seed;
    endfunction

    // Line address from bank, set and tag for the built capacity
    static function automatic line_addr_t line_at(tb_env env, int bank, int set, int tag);
      return line_addr_t'(tag) * line_addr_t'(env.cfg.bank_sets * NumBanks) +
           line_addr_t'(32'(set * int'(NumBanks) + bank));
    endfunction

    static function automatic void expect_count(tb_env env, d2h_req_opcode_e op, int low, int high,
                                                string why);
      int seen = env.model.d2h_count.exists(op) ? env.model.d2h_count[op] : 0;
      if (seen < low || seen > high)
        env.model.error(
            $sformatf("%s: %0d %s requests, expected %0d to %0d", why, seen, op.name(), low, high));
    endfunction

    static function automatic int count_of(tb_env env, d2h_req_opcode_e op);
      return env.model.d2h_count.exists(op) ? env.model.d2h_count[op] : 0;
    endfunction

    static task automatic expect_snoop(tb_env env, host_txn t, mesi_e prior, mesi_e final_state,
                                       bit fwd, string why);
      env.wait_txn(t);
      if (t.rsp.prior_state != prior || t.rsp.final_state != final_state || t.rsp.fwd_data != fwd)
        env.model.error($sformatf(
                        "%s: %s answered %s->%s fwd %0b, expected %s->%s fwd %0b",
                        why,
                        t.snp_op.name(),
                        mesi_name(
                            t.rsp.prior_state
                        ),
                        mesi_name(
                            t.rsp.final_state
                        ),
                        t.rsp.fwd_data,
                        mesi_name(
                            prior
                        ),
                        mesi_name(
                            final_state
                        ),
                        fwd
                        ));
    endtask

    // Random traffic on every port over a region whose lines share sets
    static function automatic void random_traffic(tb_env env, line_addr_t base, int tags,
                                                  bit atomics);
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

    static function automatic void cpu_traffic(tb_env env, line_addr_t base, int tags);
      env.host.cpu_enable = 1;
      env.host.cpu_base   = base;
      env.host.cpu_lines  = 16;
      env.host.cpu_stride = 1;
      if (tags > 1) begin
        env.host.cpu_lines  = tags;
        env.host.cpu_stride = env.cfg.bank_sets * NumBanks;
      end
    endfunction

    static function automatic real percentile(longint values[$], int pct);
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
    static task automatic t_smoke_rdshared(tb_env env);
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

    static task automatic t_go_data_order(tb_env env, int order);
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
        eng_op op = env.ports[i%env.cfg.num_ports].write_bytes(
            line_at(env, i % 4, 40 + i, 3), tb_rand::line(), mask_t'(tb_rand::next()), 1, 8'h7
        );
        env.ports[i%env.cfg.num_ports].push(op);
        ops.push_back(op);
      end
      foreach (ops[i]) env.wait_op(ops[i]);
      expect_count(env, D2hRdShared, 24, 24, "distinct read misses");
      env.finish();
    endtask

    static task automatic t_rdown_write(tb_env env);
      eng_op      op;
      line_addr_t line = line_at(env, 2, 7, 9);
      line_addr_t full = line_at(env, 3, 7, 9);
      start_up(env);
      env.write_bytes(0, line, tb_rand::line(), 64'h0000_0000_ffff_0f0f, 1, op);
      expect_count(env, D2hRdOwn, 1, 1, "partial write miss");
      for (int i = 0; i < 6; i++)
        env.write_bytes(i % 2, line, tb_rand::line(), mask_t'(tb_rand::next()), 1, op);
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

    static task automatic t_snoop_each(tb_env env);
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
          expect_snoop(env, t, states[s], expect_final, states[s] == MesiM, $sformatf(
                       "snoop on %s line", mesi_name(states[s])));
          env.read_line(2, line, 1, op);
        end
      end
      env.finish();
    endtask

    static task automatic t_evict_each(tb_env env);
      eng_op ops[$];
      start_up(env);
      // port 1 reads with RdAny so the host can grant E
      env.set_port_part(1, part_of(env, 1));
      env.set_policy(part_of(env, 1), 1, 0);
      env.cfg.allow_rdany = 1;
      env.cfg.rdany_s_pct = 0;
      for (int phase = 0; phase < 3; phase++) begin
        // GO_WritePull, then WritePull and GO-I in either order
        env.cfg.split_pull_pct = (phase == 0) ? 0 : 100;
        env.cfg.clean_pull_pct = (phase == 1) ? 100 : 0;
        for (int i = 0; i < 14; i++) begin
          line_addr_t line = line_at(env, phase, 5, 100 + i);
          eng_op      op;
          if (i % 2 == 0) op = env.port_agent(1).read_line(line, 1, axi_id_t'(16 + i % 4));
          else
            op = env.port_agent(
                0
            ).write_bytes(
                line, tb_rand::line(), mask_t'(tb_rand::next()), 1, axi_id_t'(i % 4)
            );
          env.port_agent(i % 2 == 0 ? 1 : 0).push(op);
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

    static task automatic t_reset_mid_traffic(tb_env env);
      line_addr_t base = line_at(env, 0, 0, 1);
      start_up(env);
      random_traffic(env, base, 12, 0);
      cpu_traffic(env, base, 1);
      env.wait_cycles(3000);
      for (int round = 0; round < 2; round++) begin
        eng_op first_read;
        eng_op first_write;
        first_read  = env.port_agent(0).read_line(base + 3, 1, 8'h5);
        first_write = env.port_agent(1).write_bytes(base + 4, tb_rand::line(), 64'hffff, 1, 8'h15);
        env.after_reset.push_back(first_read);
        env.after_reset.push_back(first_write);
        env.reset_dut(4 + round * 3);
        env.wait_op(first_read);
        env.wait_op(first_write);
        env.wait_cycles(3000);
      end
      env.finish();
    endtask

    static task automatic t_random_mixed(tb_env env);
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

      // requests of other ports served by one live tracker request
      env.stop_traffic();
      env.wait_quiet();
      $display("%s: %0d merges", env.test_name, env.model.merges);
      env.finish(env.model.merges > 0, "no request was served by another port's tracker");
    endtask

    static task automatic t_hit_latency(tb_env env);
      longint worst = 0;
      start_up(env);
      for (int i = 0; i < 8; i++) begin
        eng_op      op;
        line_addr_t line = line_at(env, i % 4, 11 + i, 4);
        eng_agent   agent = env.port_agent(i);
        agent.cfg.ready_pct = 100;
        env.read_line(i % env.cfg.num_ports, line, 1, op);
        env.wait_cycles(30);
        env.read_line(i % env.cfg.num_ports, line, 1, op);
        if (op.t_first - op.t_addr > worst) worst = op.t_first - op.t_addr;
        env.wait_cycles(30);
      end
      env.measure("hit_latency", real'(worst));
      env.finish(worst <= 10, $sformatf("idle read hit took %0d cycles", worst));
    endtask

    static task automatic t_snoop_after_go_e(tb_env env);
      start_up(env);
      for (int i = 0; i < 6; i++) begin
        line_addr_t line = line_at(env, i % 4, 30 + i, 7);
        line_t      data = tb_rand::line();
        mask_t      mask = 64'h0000_00ff_ff00_00f0;
        eng_op      op;
        host_txn    t;
        host_line   seen;
        // data first, so the GO ends the transaction and the snoop leaves with it
        env.cfg.order_mode          = (i % 2 == 0) ? 2 : 1;
        env.host.snoop_after_go     = 1;
        env.host.snoop_after_go_op  = (i < 4) ? SnpInv : SnpData;
        op = env.port_agent(0).write_bytes(line, data, mask, 1, 8'h3);
        env.port_agent(0).push(op);
        env.wait_op(op);
        env.wait_cycles(10);
        t = env.host.snoop_after_go_txn;
        if (t == null) begin
          env.model.error("no snoop followed the GO");
        end else begin
          expect_snoop(env, t, MesiM, (i < 4) ? MesiI : MesiS, 1, "snoop right after GO-E");
          seen = env.host.get_line(line);
          for (int b = 0; b < 64; b++)
          if (mask[b] && seen.mem[b*8+:8] !== data[b*8+:8])
            env.model.error(
                $sformatf("line 0x%0h byte %0d: forwarded data lacks the pending write", line, b));
        end
        env.read_line(1, line, 1, op);
      end
      env.finish();
    endtask

    static task automatic t_snoop_evict_before_pull(tb_env env);
      int caught = 0;
      start_up(env);
      env.host.hold_evict_cycles = 400;
      for (int round = 0; round < 3; round++) begin
        eng_op ops[$];
        for (int i = 0; i < 12; i++) begin
          line_addr_t line = line_at(env, round, 9, 200 + i);
          eng_op      op = env.port_agent(i % 4).write_bytes(line, tb_rand::line(), mask_t'(tb_rand::next()), 1,
                                                     axi_id_t'(i % 4 * 16 + 2));
          env.port_agent(i % 4).push(op);
          env.wait_op(op);
        end
        // snoop every line now waiting in the eviction buffer for its pull
        env.wait_cycles(20);
        for (int i = 0; i < 12; i++) begin
          line_addr_t line = line_at(env, round, 9, 200 + i);
          if (env.model.dev.exists(
                  line
              ) && env.model.dev[line].ev_live && !env.model.dev[line].ev_go) begin
            host_txn t;
            if (round == 1) t = env.host.cpu_op(TxnCpuRead, line, '0, '0);
            else t = env.host.cpu_op(TxnCpuWrite, line, tb_rand::line(), 64'hf0);
            env.wait_txn(t, 2000);
            if (t.rsp.prior_state != MesiM || !t.rsp.fwd_data)
              env.model.error($sformatf(
                              "line 0x%0h in the eviction buffer answered %s fwd %0b",
                              line,
                              mesi_name(
                                  t.rsp.prior_state
                              ),
                              t.rsp.fwd_data
                              ));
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

    static task automatic t_go_err_rdown_write(tb_env env);
      eng_op      op;
      line_addr_t line = line_at(env, 1, 12, 6);
      start_up(env);
      // partial write miss
      env.host.forced_go_valid = 1;
      env.host.forced_go       = GoErr;
      env.write_bytes(0, line, tb_rand::line(), 64'h0f0f, 1, op);
      if (op.bresp != AxiRespSlvErr)
        env.model.error($sformatf("write with GO-Err answered %s", op.bresp.name()));
      env.read_line(1, line, 1, op);
      // full-line write miss
      env.host.forced_go_valid = 1;
      env.host.forced_go       = GoErr;
      env.write_bytes(0, line_at(env, 2, 12, 6), tb_rand::line(), '1, 1, op);
      if (op.bresp != AxiRespSlvErr)
        env.model.error($sformatf("full write with GO-Err answered %s", op.bresp.name()));
      env.read_line(1, line_at(env, 2, 12, 6), 1, op);
      // upgrade from S
      env.host.forced_go_valid = 1;
      env.host.forced_go       = GoErr;
      env.write_bytes(0, line, tb_rand::line(), 64'hff00_0000, 1, op);
      if (op.bresp != AxiRespSlvErr)
        env.model.error($sformatf("upgrade with GO-Err answered %s", op.bresp.name()));
      env.read_line(2, line, 1, op);
      expect_count(env, D2hRdShared, 3, 3, "reads after GO-Err refetch");
      // atomic
      env.host.forced_go_valid = 1;
      env.host.forced_go       = GoErr;
      op = env.port_agent(3).atomic(paddr_of(line_at(env, 3, 12, 6)) + 8, 6'b100000, 3, 128'd5, '0, 8'h90);
      env.port_agent(3).push(op);
      env.wait_op(op);
      if (op.bresp != AxiRespSlvErr)
        env.model.error($sformatf("atomic with GO-Err answered %s", op.bresp.name()));
      env.read_line(1, line_at(env, 3, 12, 6), 1, op);
      // a write that follows a failed one is served normally
      env.write_bytes(0, line, tb_rand::line(), 64'h0f0f, 1, op);
      if (op.bresp != AxiRespOkay)
        env.model.error($sformatf("write after GO-Err answered %s", op.bresp.name()));
      env.read_line(1, line, 1, op);
      env.finish();
    endtask

    static task automatic t_false_sharing(tb_env env);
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
        eng_op op = env.port_agent(
            i % 2
        ).write_bytes(
            line,
            tb_rand::line(),
            mask_t'(tb_rand::next()) & 64'hffff_ffff,
            1,
            axi_id_t'(i % 2 * 16 + 4)
        );
        env.port_agent(i % 2).push(op);
        env.wait_op(op);
        env.wait_cycles(int'(tb_rand::below(30)));
        if (i % 5 == 0) begin
          op = env.port_agent(2).read_line(line, 1, 8'h25);
          env.port_agent(2).push(op);
        end
      end
      if (count_of(env, D2hRdOwn) < rounds / 4)
        env.model.error($sformatf("only %0d RdOwn in the ping-pong", count_of(env, D2hRdOwn)));
      env.finish();
    endtask

    static task automatic t_quota_snoops(tb_env env);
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
      env.finish(env.model.max_snoop_latency() <= 40, $sformatf(
                 "snoop answered after %0d cycles", env.model.max_snoop_latency()));
    endtask

    // ===========================================================================
    // Measured runs
    // ===========================================================================
    static task automatic fixed_host(tb_env env);
      env.cfg.fixed_latency    = 1;
      env.cfg.fixed_lat        = 144;
      env.cfg.d2h_init_credits = 64;
      env.cfg.valid_gap_max    = 0;
      env.cfg.ready_pct        = 100;
    endtask

    static task automatic t_tracker_loop(tb_env env);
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
      env.finish(n > 4 && sum / n <= 154.0, $sformatf(
                 "loop of %0.1f cycles over %0d requests", n > 0 ? sum / n : 0.0, n));
    endtask

    static task automatic t_a1_stream(tb_env env);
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

    static task automatic t_a2_snoop_latency(tb_env env);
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

    // SnpInv with the GO-S of an RdShared while the fill queues are long. Read
    // data comes ahead of its GO and RdOwn data comes after its GO, so the two
    // H2D channels complete trackers in the same cycles and the queues grow.
    static task automatic t_snoop_parked_fill_queue(tb_env env);
      line_addr_t base = line_at(env, 0, 0, 70);
      int         sent = 0;
      longint     start;
      real        worst;
      env.cfg.d2h_init_credits      = 64;
      env.cfg.lat_min               = 40;
      env.cfg.lat_max               = 48;
      env.cfg.order_mode            = 2;
      env.cfg.max_reads             = 32;
      env.cfg.max_writes            = 16;
      env.cfg.valid_gap_max         = 0;
      env.cfg.ready_pct             = 100;
      env.host.hold_go_cycles       = 24;
      env.host.hold_own_data_cycles = 40;
      start_up(env);
      random_traffic(env, base, 48, 0);
      foreach (env.ports[p]) env.ports[p].gen_pct = 100;
      start = env.cycle;
      while (sent < 40 && env.cycle - start < 20000) begin
        env.host.snoop_after_go        = 1;
        env.host.snoop_after_go_op     = SnpInv;
        env.host.snoop_after_go_states = 5'b00010;
        env.host.snoop_after_go_txn    = null;
        while (env.host.snoop_after_go_txn == null && env.cycle - start < 20000) env.wait_cycles(1);
        if (env.host.snoop_after_go_txn != null) sent++;
        env.wait_cycles(int'(tb_rand::range(10, 100)));
      end
      env.host.snoop_after_go = 0;
      env.stop_traffic();
      env.wait_quiet();
      if (sent < 40) env.model.error($sformatf("only %0d of 40 snoops went out with a GO-S", sent));
      worst = real'(env.model.max_snoop_latency());
      env.measure("snoop_parked_fill_queue", worst);
      env.finish(worst <= 40.0, $sformatf("a snoop took %0.0f cycles", worst));
    endtask

    localparam int CountHits = 0;
    localparam int CountMisses = 1;
    localparam int CountSnoops = 2;
    localparam int CountEvictions = 3;
    localparam int CountFull = 4;

    // ===========================================================================
    // Helpers of the directed protocol tests
    // ===========================================================================
    static function automatic int part_of(tb_env env, int part);
      return part % int'(env.cfg.num_partitions);
    endfunction

    static function automatic int port_of(tb_env env, int port);
      return port % int'(env.cfg.num_ports);
    endfunction

    // D2H requests for one line sent at or after a cycle
    static function automatic int reqs_on(tb_env env, line_addr_t line, longint from,
                                          d2h_req_opcode_e op);
      int n = 0;
      foreach (env.model.req_history[i])
      if (env.model.req_history[i].req.addr == line && env.model.req_history[i].time_sent >= from &&
          env.model.req_history[i].req.opcode == op)
        n++;
      return n;
    endfunction

    static function automatic int reqs_any(tb_env env, line_addr_t line, longint from);
      int n = 0;
      foreach (env.model.req_history[i])
      if (env.model.req_history[i].req.addr == line && env.model.req_history[i].time_sent >= from &&
          env.model.req_history[i].req.opcode != D2hCacheFlushed)
        n++;
      return n;
    endfunction

    static function automatic pin_req last_req(tb_env env, line_addr_t line, d2h_req_opcode_e op);
      for (int i = env.model.req_history.size() - 1; i >= 0; i--)
      if (env.model.req_history[i].req.addr == line && env.model.req_history[i].req.opcode == op)
        return env.model.req_history[i];
      return null;
    endfunction

    static function automatic bit allocating(d2h_req_opcode_e op);
      return op inside {D2hRdShared, D2hRdAny, D2hRdOwn, D2hRdOwnNoData};
    endfunction

    static task automatic wait_count(tb_env env, d2h_req_opcode_e op, int target, int limit = 5000);
      longint start = env.cycle;
      while (count_of(
          env, op
      ) < target) begin
        env.wait_cycles(1);
        if (env.cycle - start > longint'(limit)) begin
          env.report_outstanding();
          $fatal(1, "[%0d] %s: %0d %s requests never sent", env.cycle, env.test_name, target,
                 op.name());
        end
      end
    endtask

    static task automatic run_op(tb_env env, int port, eng_op op);
      env.port_agent(port).push(op);
      env.wait_op(op);
    endtask

    static task automatic expect_resp(tb_env env, eng_op op, axi_resp_e resp, string why);
      if (op.is_write || op.is_atomic) begin
        if (op.bresp != resp)
          env.model.error(
              $sformatf(
              "%s: %s answered B %s, expected %s", why, op.name(), op.bresp.name(), resp.name()));
      end else begin
        foreach (op.rresp[n])
        if (op.rresp[n] != resp)
          env.model.error($sformatf(
                          "%s: %s beat %0d answered %s, expected %s",
                          why,
                          op.name(),
                          n,
                          op.rresp[n].name(),
                          resp.name()
                          ));
      end
    endtask

    // Partition that reads with RdAny; the host grants S or E by rdany_s_pct
    static task automatic read_any_on(tb_env env, int port);
      env.set_port_part(port_of(env, port), part_of(env, 1));
      env.set_policy(part_of(env, 1), 1, 0);
      env.cfg.allow_rdany = 1;
    endtask

    static task automatic check_irq_flush(tb_env env);
      logic [31:0] value;
      env.csr_read(12'h020, value);
      if (!value[3]) env.model.error("IRQ_STATUS flush-done bit not set at the end of the flush");
      if (env.apb.vif.irq !== 1'b1)
        env.model.error("irq low with the flush-done bit set and enabled");
      env.csr_write(12'h020, 32'h8);
      env.csr_read(12'h020, value);
      if (value[3]) env.model.error("IRQ_STATUS flush-done bit not cleared by writing 1");
      env.wait_cycles(2);
      if (env.apb.vif.irq !== 1'b0)
        env.model.error("irq still high after the flush-done bit was cleared");
    endtask

    // ===========================================================================
    // Protocol model counterexamples
    // ===========================================================================
    // M1, P6: a write fill must keep its line until the write is performed,
    // although a miss of the same partition wants the only way of the set
    static task automatic t_write_fill_victim(tb_env env);
      int part = part_of(env, 1);
      start_up(env);
      for (int p = 0; p < int'(env.cfg.num_ports); p++) env.set_port_part(p, part);
      env.set_way_mask(part, 8'h01);
      for (int round = 0; round < 48; round++) begin
        int         bank = round % 4;
        int         set = 20 + round % 8;
        line_addr_t a = line_at(env, bank, set, 300 + round);
        line_addr_t b = line_at(env, bank, set, 400 + round);
        line_addr_t c = line_at(env, bank, set, 500 + round);
        eng_op      ops[$];
        mask_t      mask = (round % 2 == 0) ? '1 : mask_t'(tb_rand::next());
        env.cfg.order_mode = round % 3;
        ops.push_back(env.port_agent(0).write_bytes(a, tb_rand::line(), mask, 1, 8'h01));
        ops.push_back(env.port_agent(1).read_line(b, 1, 8'h12));
        ops.push_back(env.port_agent(2).write_bytes(
                      c, tb_rand::line(), mask_t'(tb_rand::next()), 1, 8'h23));
        ops.push_back(env.port_agent(3).read_line(a, 1, 8'h34));
        env.port_agent(0).push(ops[0]);
        env.port_agent(1).push(ops[1]);
        env.port_agent(2).push(ops[2]);
        env.port_agent(3).push(ops[3]);
        foreach (ops[i]) env.wait_op(ops[i]);
        foreach (ops[i])
        if (ops[i].is_write) expect_resp(env, ops[i], AxiRespOkay, "write beside a victim search");
        begin
          eng_op op;
          env.read_line(1, a, 1, op);
          env.read_line(2, c, 1, op);
        end
      end
      env.set_way_mask(part, 8'hff);
      if (count_of(env, D2hRdOwnNoData) < 12) env.model.error("too few full-line write misses");
      if (count_of(env, D2hDirtyEvict) < 24) env.model.error("too few victims of written lines");
      env.finish();
    endtask

    // M4: a GO and a snoop to one line in one cycle are taken GO first
    static task automatic t_go_snoop_same_cycle(tb_env env);
      h2d_snp_opcode_e ops[3] = '{SnpInv, SnpData, SnpCur};
      int              cases = 0;
      start_up(env);
      read_any_on(env, 1);
      for (int state = 0; state < 2; state++) begin
        for (int o = 0; o < 3; o++) begin
          for (int timing = 0; timing < 2; timing++) begin
            line_addr_t line = line_at(env, (o + timing) % 4, 12 + state * 6 + o * 2 + timing, 40);
            mesi_e      granted = (state == 0) ? MesiS : MesiE;
            mesi_e      expect_final;
            eng_op      op;
            host_txn    t;
            host_txn    w;
            pin_req     r;
            int         earlier;
            // timing 0: data first, then GO and snoop together; 1: all three together
            env.cfg.fixed_latency = (timing == 1);
            env.cfg.fixed_lat     = 30;
            env.cfg.order_mode    = 2;
            env.cfg.rdany_s_pct   = (state == 0) ? 100 : 0;
            env.host.snoop_after_go        = 1;
            env.host.snoop_after_go_op     = ops[o];
            env.host.snoop_after_go_states = (state == 0) ? 5'b00010 : 5'b00100;
            env.host.snoop_after_go_txn    = null;
            env.read_line(state == 0 ? 0 : 1, line, 1, op);
            expect_resp(env, op, AxiRespOkay, "read before the snoop");
            env.wait_cycles(5);
            t = env.host.snoop_after_go_txn;
            if (t == null) begin
              env.model.error($sformatf("line 0x%0h: no snoop went out with the GO", line));
              continue;
            end
            env.wait_txn(t);
            // the read may be sent again when the snoop took the filled line first
            r = null;
            foreach (env.model.req_history[k])
            if (env.model.req_history[k].req.addr == line && env.model.req_history[k].time_go == t.t_snoop)
              r = env.model.req_history[k];
            if (r == null)
              env.model.error(
                  $sformatf("line 0x%0h: no GO in the cycle of the snoop at %0d", line, t.t_snoop));
            env.model.snoop_final(ops[o], granted, expect_final);
            expect_snoop(env, t, granted, expect_final, 0, "snoop in the cycle of the GO");

            // a host write now must not leave an old copy in the device
            earlier = reqs_any(env, line, 0);
            w = env.host.cpu_op(TxnCpuWrite, line, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1);
            env.wait_txn(w);
            env.read_line(0, line, 1, op);
            if (reqs_any(env, line, 0) != earlier + 1)
              env.model.error(
                  $sformatf(
                  "line 0x%0h: read after the host write was served from an old copy", line));
            cases++;
          end
        end
      end
      env.host.snoop_after_go = 0;
      env.cfg.fixed_latency   = 0;
      if (cases != 12) env.model.error($sformatf("only %0d of 12 cases ran", cases));
      env.finish();
    endtask

    // M8: an upgrade fill installs the host data, never the old S copy that a
    // SnpInv took while the RdOwn waited
    static task automatic t_upgrade_snoop_race(tb_env env);
      start_up(env);
      env.host.hold_own_cycles = 150;
      for (int i = 0; i < 12; i++) begin
        line_addr_t line = line_at(env, i % 4, 16 + i, 50);
        eng_op      op;
        eng_op      wr;
        host_txn    t;
        int         owns = count_of(env, D2hRdOwn);
        env.cfg.order_mode = i % 3;
        env.read_line(0, line, 1, op);
        wr = env.port_agent(1).write_bytes(
            line, tb_rand::line(), (i % 3 == 2) ? 64'h1 : mask_t'(tb_rand::next()), 1, 8'h17);
        env.port_agent(1).push(wr);
        wait_count(env, D2hRdOwn, owns + 1);
        if (i % 2 == 0) begin
          t = env.host.cpu_op(TxnCpuWrite, line, tb_rand::line(),
                              mask_t'(tb_rand::next()) | 64'h8000_0000_0000_0000);
          env.wait_txn(t);
          if (t.rsp.prior_state != MesiS || t.rsp.final_state != MesiI || t.rsp.fwd_data)
            env.model.error($sformatf(
                            "line 0x%0h: SnpInv during the upgrade answered %s->%s fwd %0b, expected S->I",
                            line,
                            mesi_name(
                                t.rsp.prior_state
                            ),
                            mesi_name(
                                t.rsp.final_state
                            ),
                            t.rsp.fwd_data
                            ));
        end else begin
          t = env.host.snoop(line, SnpInv);
          expect_snoop(env, t, MesiS, MesiI, 0, "SnpInv during the upgrade");
          t = env.host.cpu_op(TxnCpuWrite, line, tb_rand::line(), mask_t'(tb_rand::next()));
          env.wait_txn(t);
        end
        env.wait_op(wr);
        expect_resp(env, wr, AxiRespOkay, "upgrade write");
        if (reqs_on(env, line, 0, D2hRdOwn) != 1)
          env.model.error(
              $sformatf("line 0x%0h: %0d RdOwn for one write", line, reqs_on(env, line, 0, D2hRdOwn)
              ));
        env.read_line(2, line, 1, op);
        env.read_line(3, line, 0, op);
      end
      env.host.hold_own_cycles = 0;
      env.finish();
    endtask

    // P1: a way with a partial write in flight is never taken as a victim
    static task automatic t_victim_rmw_busy(tb_env env);
      int narrow = part_of(env, 1);
      start_up(env);
      env.set_port_part(0, narrow);
      env.set_way_mask(narrow, 8'h01);
      for (int round = 0; round < 40; round++) begin
        line_addr_t a = line_at(env, round % 4, 8 + round % 6, 600 + 2 * round);
        line_addr_t b = line_at(env, round % 4, 8 + round % 6, 601 + 2 * round);
        eng_op      op;
        eng_op      ops[$];
        env.write_bytes(0, a, tb_rand::line(), mask_t'(tb_rand::next()), 1, op);
        for (int k = 0; k < 4; k++) begin
          op = env.port_agent(1 + k % 3).write_bytes(a, tb_rand::line(), mask_t'(tb_rand::next()),
                                                     1, axi_id_t'('h40 + k));
          env.port_agent(1 + k % 3).push(op);
          ops.push_back(op);
        end
        env.wait_cycles(int'(tb_rand::below(6)));
        op = (round % 2 == 0) ? env.port_agent(0).read_line(b, 1, 8'h02) :
            env.port_agent(0).write_bytes(b, tb_rand::line(), mask_t'(tb_rand::next()), 1, 8'h03);
        env.port_agent(0).push(op);
        ops.push_back(op);
        foreach (ops[i]) env.wait_op(ops[i]);
        foreach (ops[i])
        if (ops[i].is_write) expect_resp(env, ops[i], AxiRespOkay, "write beside a victim");
        env.read_line(1, a, 1, op);
        env.read_line(2, b, 1, op);
      end
      env.set_way_mask(narrow, 8'hff);
      env.finish();
    endtask

    // P2: partial writes and atomics to one line from several ports a cycle apart
    static task automatic t_dr01_interlock(tb_env env);
      int saved_gap = int'(env.cfg.valid_gap_max);
      start_up(env);
      env.cfg.valid_gap_max = 0;
      for (int round = 0; round < 40; round++) begin
        line_addr_t line = line_at(env, round % 4, 30 + round % 5, 700 + round);
        eng_op      op;
        eng_op      ops[$];
        int         owner[64];
        env.write_bytes(0, line, tb_rand::line(), '1, 1, op);
        for (int b = 0; b < 64; b++) owner[b] = int'(tb_rand::below(4));
        if (round % 3 != 2) begin
          for (int k = 0; k < 4; k++) begin
            mask_t mask = '0;
            for (int b = 0; b < 64; b++) mask[b] = (owner[b] == k);
            op = env.port_agent(k).write_bytes(line, tb_rand::line(), mask, 1, axi_id_t'('h50 + k));
            ops.push_back(op);
          end
        end else begin
          for (int k = 0; k < 4; k++) begin
            logic [5:0] atop = (k % 2 == 0) ? 6'b100000 : 6'b010011;
            op = env.port_agent(
                k
            ).atomic(
                paddr_of(
                    line
                ) + PaddrWidth'(8 * k),
                atop,
                3,
                128'(tb_rand::next()),
                '0,
                axi_id_t'('h58 + k)
            );
            ops.push_back(op);
          end
        end
        foreach (ops[k]) env.port_agent(k).push(ops[k]);
        foreach (ops[k]) env.wait_op(ops[k]);
        foreach (ops[k]) expect_resp(env, ops[k], AxiRespOkay, "write to a shared line");
        env.read_line(4, line, 1, op);
      end
      env.cfg.valid_gap_max = saved_gap;
      env.finish();
    endtask

    // P3, P4: a hit in the other way group, read-modify-writes and fills of
    // that group meet on its RAM port
    static task automatic t_way_group_retry(tb_env env);
      int low = part_of(env, 1);
      int high = part_of(env, 2);
      line_addr_t hit_lines[$];
      start_up(env);
      env.cfg.valid_gap_max = 0;
      env.set_port_part(0, low);
      env.set_port_part(1, high);
      env.set_port_part(2, high);
      env.set_way_mask(low, 8'h0f);
      env.set_way_mask(high, 8'hf0);
      for (int i = 0; i < 16; i++) begin
        eng_op op;
        hit_lines.push_back(line_at(env, i % 4, 40 + i / 4, 800));
        hit_lines.push_back(line_at(env, i % 4, 40 + i / 4, 801));
        env.write_bytes(1, hit_lines[2*i], tb_rand::line(), '1, 1, op);
        env.write_bytes(2, hit_lines[2*i+1], tb_rand::line(), '1, 1, op);
      end
      for (int round = 0; round < 60; round++) begin
        int    bank = round % 4;
        eng_op ops[$];
        int    owners[$];
        for (int k = 0; k < 3; k++) begin
          ops.push_back(env.port_agent(0).read_line(
                        hit_lines[8*(round%2)+2*k+(bank%2)], 1, axi_id_t'('h60 + k)));
          owners.push_back(0);
        end
        ops.push_back(env.port_agent(1).write_bytes(
                      hit_lines[16+2*(round%8)], tb_rand::line(), mask_t'(tb_rand::next()), 1, 8'h64
                      ));
        owners.push_back(1);
        ops.push_back(env.port_agent(2).read_line(
                      line_at(env, bank, 44 + round % 4, 810 + round), 1, 8'h65));
        owners.push_back(2);
        ops.push_back(env.port_agent(2).write_bytes(
                      hit_lines[17+2*(round%7)], tb_rand::line(), mask_t'(tb_rand::next()), 1, 8'h66
                      ));
        owners.push_back(2);
        foreach (ops[i]) env.port_agent(owners[i]).push(ops[i]);
        foreach (ops[i]) env.wait_op(ops[i]);
        foreach (ops[i])
        expect_resp(env, ops[i], AxiRespOkay, "access beside a way-group conflict");
      end
      foreach (hit_lines[i]) begin
        eng_op op;
        env.read_line(3, hit_lines[i], 1, op);
      end
      env.finish();
    endtask

    // ===========================================================================
    // Flush commands
    // ===========================================================================
    static task automatic t_flush_addr(tb_env env);
      line_addr_t lines[$];
      mesi_e      states[$];
      start_up(env);
      env.cfg.lat_min = 20;
      env.cfg.lat_max = 60;
      read_any_on(env, 1);
      env.csr_write(12'h024, 32'h8);

      // lines held I, S, E and M in sets of their own
      for (int i = 0; i < 16; i++) begin
        line_addr_t line = line_at(env, i % 4, 8 + i / 4, 60 + i);
        mesi_e      state = mesi_e'(i % 4);
        eng_op      op;
        env.cfg.rdany_s_pct = (state == MesiS) ? 100 : 0;
        case (state)
          MesiS, MesiE: env.read_line(1, line, 1, op);
          MesiM:        env.write_bytes(0, line, tb_rand::line(), mask_t'(tb_rand::next()), 1, op);
          default: ;
        endcase
        lines.push_back(line);
        states.push_back(state);
      end

      // traffic beside the flushes, away from their sets
      if (env.cfg.num_ports > 2) begin
        random_traffic(env, line_at(env, 0, 0, 3), 6, 0);
        env.ports[0].gen_mode = 0;
        env.ports[1].gen_mode = 0;
        cpu_traffic(env, line_at(env, 0, 0, 3), 1);
      end

      foreach (lines[i]) begin
        logic [31:0] status;
        longint      start = env.cycle;
        longint      last_busy;
        longint      done_at;
        pin_req      fl;
        eng_op       op;
        string       what = $sformatf("flush of line 0x%0h held %s", lines[i], mesi_name(states[i]));
        env.start_flush(FlushAddr, 0, lines[i]);
        env.csr_read(12'h03c, status);
        if (status[1:0] != 2'b01)
          env.model.error($sformatf("%s: FLUSH_STATUS 0x%0h after the command", what, status));
        env.wait_flush(last_busy, done_at);
        if (reqs_on(
                env, lines[i], start, D2hDirtyEvict
            ) != (states[i] == MesiM ? 1 : 0) || reqs_on(
                env, lines[i], start, D2hCleanEvict
            ) != (states[i] == MesiE ? 1 : 0))
          env.model.error($sformatf(
                          "%s: %0d DirtyEvict and %0d CleanEvict",
                          what,
                          reqs_on(
                              env, lines[i], start, D2hDirtyEvict
                          ),
                          reqs_on(
                              env, lines[i], start, D2hCleanEvict
                          )
                          ));
        if (reqs_on(env, lines[i], start, D2hClFlush) != 1) begin
          env.model.error($sformatf(
                          "%s: %0d CLFlush", what, reqs_on(env, lines[i], start, D2hClFlush)));
        end else begin
          fl = last_req(env, lines[i], D2hClFlush);
          if (fl.time_go < 0 || fl.time_go > done_at)
            env.model.error(
                $sformatf(
                "%s: flush done at %0d before the CLFlush GO at %0d", what, done_at, fl.time_go));
          foreach (env.model.req_history[k])
          if (env.model.req_history[k].req.addr == lines[i] && env.model.req_history[k].time_sent >= start &&
              env.model.req_history[k].req.opcode inside {D2hDirtyEvict, D2hCleanEvict} &&
              env.model.req_history[k].time_done > fl.time_sent)
            env.model.error($sformatf(
                            "%s: CLFlush at %0d before the eviction released at %0d",
                            what,
                            fl.time_sent,
                            env.model.req_history[k].time_done
                            ));
        end
        $display("[%0d] %s: busy seen to %0d, done seen at %0d", env.cycle, what, last_busy,
                 done_at);
        check_irq_flush(env);
        env.read_line(0, lines[i], 1, op);
        if (reqs_any(env, lines[i], done_at) == 0)
          env.model.error($sformatf("%s: read after the flush hit a line that should be gone", what
                          ));
      end
      env.finish();
    endtask

    // Preload of flush tests: per partition, lines held S or E and lines held M
    static task automatic preload_part(tb_env env, int read_port, int write_port, int tag,
                                       ref line_addr_t lines[$]);
      for (int i = 0; i < 16; i++) begin
        line_addr_t line = line_at(env, i % 4, 16 + i / 4, tag);
        eng_op      op;
        if (i % 2 == 0) env.read_line(read_port, line, 1, op);
        else env.write_bytes(write_port, line, tb_rand::line(), mask_t'(tb_rand::next()), 1, op);
        lines.push_back(line);
      end
    endtask

    // Accesses of one port while a flush runs: hits on its own lines, then
    // misses, a full and a partial write and an atomic on fresh lines
    static task automatic flush_side_traffic(tb_env env, int port, line_addr_t own[$], int tag,
                                             bit misses, ref eng_op ops[$],
                                             ref line_addr_t fresh[$], ref eng_op atomic_op);
      for (int i = 0; i < 8; i++) begin
        eng_op op = env.port_agent(port).read_line(own[2*i], 1, axi_id_t'(port * 16 + 2));
        env.port_agent(port).push(op);
        ops.push_back(op);
      end
      if (!misses) return;
      for (int i = 0; i < 6; i++) begin
        line_addr_t line = line_at(env, i % 4, 24 + i, tag);
        eng_op      op;
        case (i % 3)
          0:       op = env.port_agent(port).read_line(line, 1, axi_id_t'(port * 16 + 3));
          1:       op = env.port_agent(port).write_bytes(line, tb_rand::line(), '1, 1, axi_id_t'(port * 16 + 4));
          default: op = env.port_agent(port).write_bytes(line, tb_rand::line(), 64'h00ff_0f00, 1,
                                                       axi_id_t'(port * 16 + 4));
        endcase
        env.port_agent(port).push(op);
        ops.push_back(op);
        fresh.push_back(line);
      end
      atomic_op = env.port_agent(
          port
      ).atomic(
          paddr_of(
              line_at(env, 1, 31, tag)
          ) + 16,
          6'b100000,
          3,
          128'd7,
          '0,
          axi_id_t'(port * 16 + 5)
      );
      env.port_agent(port).push(atomic_op);
      ops.push_back(atomic_op);
    endtask

    // No allocating request for the flushed lines while the flush was seen busy
    static function automatic void check_noalloc(tb_env env, line_addr_t fresh[$], longint from,
                                                 longint last_busy, line_addr_t atomic_line);
      int seen = 0;
      foreach (env.model.req_history[k]) begin
        pin_req r = env.model.req_history[k];
        bit     watched = 0;
        foreach (fresh[i]) if (fresh[i] == r.req.addr) watched = 1;
        if (!watched || r.time_sent < from) continue;
        if (r.time_sent <= last_busy) begin
          seen++;
          if (allocating(r.req.opcode))
            env.model.error($sformatf(
                            "%s for line 0x%0h at %0d while the flush was busy (to %0d)",
                            r.req.opcode.name(),
                            r.req.addr,
                            r.time_sent,
                            last_busy
                            ));
        end
      end
      if (seen == 0) env.model.error("no miss reached the host while the flush was busy");
      foreach (env.model.req_history[k])
      if (env.model.req_history[k].req.addr == atomic_line && env.model.req_history[k].time_sent >= from &&
          env.model.req_history[k].time_sent <= last_busy)
        env.model.error($sformatf(
                        "atomic sent %s at %0d while the flush was busy",
                        env.model.req_history[k].req.opcode.name(),
                        env.model.req_history[k].time_sent
                        ));
    endfunction

    static task automatic t_flush_group(tb_env env, bit all);
      int          flushed = part_of(env, 1);
      line_addr_t  keep[$];
      line_addr_t  gone[$];
      line_addr_t  fresh[$];
      eng_op       ops[$];
      eng_op       atomic_op;
      logic [31:0] status;
      longint      start;
      longint      busy_from;
      longint      last_busy;
      longint      done_at;
      int          evictions;
      if (!all && env.cfg.num_partitions < 2) begin
        env.model.error("flush_partition needs two partitions");
        env.finish();
      end
      start_up(env);
      env.cfg.lat_min = 20;
      env.cfg.lat_max = 60;
      env.set_port_part(2, flushed);
      env.set_port_part(3, flushed);
      env.set_policy(flushed, 1, 0);
      env.cfg.allow_rdany = 1;
      env.cfg.rdany_s_pct = 50;
      env.csr_write(12'h024, 32'h8);
      preload_part(env, 0, 1, 900, keep);
      preload_part(env, 2, 3, 901, gone);
      if (all) foreach (keep[i]) gone.push_back(keep[i]);
      env.host.hold_evict_cycles = 300;

      // the flush, with hits and misses beside it
      start = env.cycle;
      env.model.noalloc_window = 1;
      env.start_flush(all ? FlushAll : FlushPartition, flushed, '0);
      env.csr_read(12'h03c, status);
      busy_from = env.cycle;
      if (status[1:0] != 2'b01)
        env.model.error($sformatf("FLUSH_STATUS 0x%0h after the command", status));
      flush_side_traffic(env, 2, gone, 902, 1, ops, fresh, atomic_op);
      if (all) flush_side_traffic(env, 0, keep, 903, 1, ops, fresh, atomic_op);
      else flush_side_traffic(env, 0, keep, 903, 0, ops, fresh, atomic_op);
      env.wait_flush(last_busy, done_at);
      env.model.noalloc_window = 0;
      env.host.hold_evict_cycles = 0;
      foreach (ops[i]) env.wait_op(ops[i]);
      foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "access beside the flush");
      check_irq_flush(env);
      check_noalloc(env, fresh, busy_from, last_busy, line_of(atomic_op.aw.addr));

      // D2H messages of the flush
      evictions = 0;
      foreach (env.model.req_history[k])
        if (env.model.req_history[k].time_sent >= start &&
          env.model.req_history[k].req.opcode inside {D2hDirtyEvict, D2hCleanEvict}) begin
          bit listed = 0;
          foreach (gone[i]) if (gone[i] == env.model.req_history[k].req.addr) listed = 1;
          if (!listed)
            env.model.error($sformatf(
                            "flush evicted line 0x%0h of a partition it does not cover",
                            env.model.req_history[k].req.addr
                            ));
          evictions++;
        end
      if (evictions == 0) env.model.error("flush sent no eviction");
      if (count_of(env, D2hClFlush) != 0) env.model.error("flush walk sent CLFlush");
      if (all) begin
        pin_req cf = null;
        foreach (env.model.req_history[k])
        if (env.model.req_history[k].req.opcode == D2hCacheFlushed) begin
          if (cf != null) env.model.error("CacheFlushed sent twice");
          cf = env.model.req_history[k];
        end
        if (cf == null) env.model.error("flush-all ended without CacheFlushed");
        else if (cf.time_go < 0 || cf.time_go > done_at)
          env.model.error($sformatf(
                          "flush done at %0d before the CacheFlushed GO at %0d", done_at, cf.time_go
                          ));
      end else if (count_of(env, D2hCacheFlushed) != 0) begin
        env.model.error("partition flush sent CacheFlushed");
      end

      // flushed lines miss, kept lines hit
      foreach (gone[i]) begin
        eng_op op;
        env.read_line(2, gone[i], 1, op);
        if (reqs_any(env, gone[i], done_at) == 0)
          env.model.error($sformatf("line 0x%0h still cached after the flush", gone[i]));
      end
      if (!all)
        foreach (keep[i]) begin
          eng_op op;
          env.read_line(0, keep[i], 1, op);
          if (reqs_any(env, keep[i], start) != 0)
            env.model.error(
                $sformatf("line 0x%0h of another partition left the cache in the flush", keep[i]));
        end
      env.finish();
    endtask

    // ===========================================================================
    // Counters
    // ===========================================================================
    static task automatic t_csr_counters(tb_env env);
      longint      expect_value[8][5];
      int          pa = port_of(env, 0);
      int          pb = port_of(env, 1);
      int          pe = port_of(env, 2);
      int          pf = port_of(env, 3);
      int          part_a = part_of(env, 0);
      int          part_b = part_of(env, 1);
      int          part_e = part_of(env, 2);
      int          part_f = part_of(env, 3);
      longint      full_low;
      longint      full_high;
      longint      from;
      eng_op       op;
      eng_op       ops[$];
      env.cfg.fixed_latency = 1;
      env.cfg.fixed_lat     = 40;
      start_up(env);
      foreach (expect_value[n, k]) expect_value[n][k] = 0;
      env.set_port_part(pb, part_b);
      env.set_port_part(pe, part_e);
      env.set_port_part(pf, part_f);
      if (pa != pb && pa != pe && pa != pf) env.set_port_part(pa, part_a);

      // read misses, then hits
      for (int i = 0; i < 6; i++) env.read_line(pa, line_at(env, i % 4, 1, 100 + i), 1, op);
      for (int i = 0; i < 6; i++) env.read_line(pa, line_at(env, i % 4, 1, 100 + i), 1, op);
      expect_value[part_a][CountMisses] += 6;
      expect_value[part_a][CountHits] += 6;

      // write misses, then write and read hits
      for (int i = 0; i < 5; i++)
        env.write_bytes(pb, line_at(env, i % 4, 2, 100 + i), tb_rand::line(), 64'hff, 1, op);
      for (int i = 0; i < 5; i++)
        env.write_bytes(pb, line_at(env, i % 4, 2, 100 + i), tb_rand::line(), 64'hff00, 1, op);
      for (int i = 0; i < 3; i++) env.read_line(pb, line_at(env, i % 4, 2, 100 + i), 1, op);
      expect_value[part_b][CountMisses] += 5;
      expect_value[part_b][CountHits] += 8;

      // upgrades from S are misses
      for (int i = 0; i < 2; i++)
        env.write_bytes(pa, line_at(env, i % 4, 1, 100 + i), tb_rand::line(), 64'hf, 1, op);
      expect_value[part_a][CountMisses] += 2;

      // snoops count for the partition that allocated the line
      for (int i = 0; i < 2; i++) begin
        host_txn t = env.host.snoop(line_at(env, i % 4, 2, 100 + i), SnpData);
        env.wait_txn(t);
      end
      expect_value[part_b][CountSnoops] += 2;
      begin
        host_txn t = env.host.snoop(line_at(env, 2, 1, 102), SnpInv);
        env.wait_txn(t);
      end
      expect_value[part_a][CountSnoops] += 1;

      // evictions from a one-way partition
      env.set_way_mask(part_e, 8'h01);
      for (int i = 0; i < 3; i++)
        env.write_bytes(pe, line_at(env, 0, 3, 100 + i), tb_rand::line(), 64'hf0, 1, op);
      env.set_way_mask(part_e, 8'hff);
      expect_value[part_e][CountMisses] += 3;
      expect_value[part_e][CountEvictions] += 2;

      // tracker-full cycles behind a one-tracker cap
      env.set_trackers(part_f, 0, 1);
      from = env.cycle;
      for (int i = 0; i < 4; i++) begin
        op = env.port_agent(pf).read_line(line_at(env, i % 4, 4, 100 + i), 1, axi_id_t'('h70 + i));
        env.port_agent(pf).push(op);
        ops.push_back(op);
      end
      foreach (ops[i]) env.wait_op(ops[i]);
      full_high = env.cycle - from;
      full_low  = 3 * longint'(env.cfg.fixed_lat);
      env.set_trackers(part_f, 0, int'(env.cfg.num_trackers));
      expect_value[part_f][CountMisses] += 4;
      env.wait_quiet();
      env.wait_cycles(20);

      for (int n = 0; n < 8; n++) begin
        for (int k = 0; k < 5; k++) begin
          longint value;
          string  kinds[5] = '{"hits", "misses", "snoops", "evictions", "tracker-full cycles"};
          env.read_counter(n, k, value);
          if (n >= int'(env.cfg.num_partitions)) begin
            if (value != 0)
              env.model.error($sformatf("absent partition %0d %s reads %0d", n, kinds[k], value));
          end else if (k == CountFull) begin
            if (n == part_f && (value < full_low || value > full_high))
              env.model.error($sformatf(
                              "partition %0d tracker-full cycles %0d, expected %0d to %0d",
                              n,
                              value,
                              full_low,
                              full_high
                              ));
            if (n != part_f && value != 0)
              env.model.error($sformatf(
                              "partition %0d tracker-full cycles %0d, expected 0", n, value));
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
    // GO-I and GO-Err
    // ===========================================================================
    static task automatic t_go_read(tb_env env, go_state_e go);
      start_up(env);
      read_any_on(env, 1);
      for (int i = 0; i < 8; i++) begin
        line_addr_t line = line_at(env, i % 4, 10 + i, 60);
        int         port = (i % 2 == 0) ? 0 : 1;
        eng_op      op;
        int         earlier = reqs_any(env, line, 0);
        env.cfg.rdany_s_pct = (i % 4 == 1) ? 100 : 0;
        env.cfg.order_mode  = i % 3;
        env.host.forced_go_valid = 1;
        env.host.forced_go       = go;
        op = env.port_agent(port).make(0, paddr_of(line), (i % 4 == 3) ? 0 : 1, 5, AxiBurstIncr, 4'b1111,
                                     axi_id_t'('h20 + i));
        run_op(env, port, op);
        expect_resp(env, op, go == GoErr ? AxiRespSlvErr : AxiRespOkay, $sformatf(
                    "read with GO-%s", go.name()));
        if (reqs_any(env, line, 0) != earlier + 1)
          env.model.error(
              $sformatf(
              "line 0x%0h: %0d requests for the first read", line, reqs_any(env, line, 0) - earlier
              ));
        // never cached: the next read asks the host again
        env.read_line(port, line, 1, op);
        expect_resp(env, op, AxiRespOkay, "read after the failed fill");
        if (reqs_any(env, line, 0) != earlier + 2)
          env.model.error(
              $sformatf("line 0x%0h: read after GO-%s was served from the cache", line, go.name()));
        env.read_line(port, line, 1, op);
        if (reqs_any(env, line, 0) != earlier + 2)
          env.model.error($sformatf("line 0x%0h: third read was not a hit", line));
      end
      env.finish();
    endtask

    static task automatic t_go_err_write(tb_env env);
      start_up(env);
      for (int i = 0; i < 8; i++) begin
        line_addr_t line = line_at(env, i % 4, 20 + i, 61);
        bit         full = (i % 2 == 0);
        bit         cur = (i % 4 == 2);
        int         port = cur ? 1 : 0;
        eng_op      op;
        pin_req     r;
        d2h_req_opcode_e opcode = full ? (cur ? D2hWrCur : D2hItoMWr) : D2hWrInv;
        if (cur) begin
          env.set_port_part(port_of(env, 1), part_of(env, 1));
          env.set_policy(part_of(env, 1), 0, 1);
          env.cfg.allow_wrcur = 1;
        end
        env.host.forced_go_valid = 1;
        env.host.forced_go       = GoErr;
        env.write_bytes(port, line, tb_rand::line(), full ? '1 : mask_t'(tb_rand::next()), 0, op);
        expect_resp(env, op, AxiRespSlvErr, "non-allocating write with GO-Err");
        r = last_req(env, line, opcode);
        if (r == null) env.model.error($sformatf("line 0x%0h: no %s sent", line, opcode.name()));
        else if (r.pull_data_seen)
          env.model.error($sformatf("line 0x%0h: data sent after GO-Err", line));
        if (cur) env.set_policy(part_of(env, 1), 0, 0);
        env.read_line(2, line, 1, op);
      end
      env.finish();
    endtask

    // ===========================================================================
    // Non-allocating accesses
    // ===========================================================================
    static task automatic t_noalloc_read(tb_env env);
      logic [3:0] noalloc[8] = '{4'b0000, 4'b0001, 4'b0010, 4'b0011, 4'b0100, 4'b1000, 4'b1101, 4'b1001};
      logic [3:0] alloc[4] = '{4'b0110, 4'b1010, 4'b1110, 4'b1111};
      start_up(env);
      foreach (noalloc[c]) begin
        line_addr_t line = line_at(env, c % 4, 8 + c, 62);
        for (int k = 0; k < 2; k++) begin
          eng_op op = env.port_agent(
              c
          ).make(
              0,
              paddr_of(
                  line
              ) + PaddrWidth'(k * 16),
              k == 0 ? 1 : 3,
              k == 0 ? 5 : 2,
              AxiBurstIncr,
              noalloc[c],
              axi_id_t'('h30 + c)
          );
          run_op(env, c, op);
          expect_resp(env, op, AxiRespOkay, "non-allocating read");
          if (reqs_on(env, line, 0, D2hRdCurr) != k + 1 || reqs_any(env, line, 0) != k + 1)
            env.model.error($sformatf(
                            "cache 0x%0h line 0x%0h: %0d RdCurr of %0d requests after %0d reads",
                            noalloc[c],
                            line,
                            reqs_on(
                                env, line, 0, D2hRdCurr
                            ),
                            reqs_any(
                                env, line, 0
                            ),
                            k + 1
                            ));
        end
      end
      foreach (alloc[c]) begin
        line_addr_t line = line_at(env, c % 4, 18 + c, 62);
        eng_op      op;
        for (int k = 0; k < 2; k++) begin
          op = env.port_agent(c).make(0, paddr_of(line), 1, 5, AxiBurstIncr, alloc[c],
                                      axi_id_t'('h38 + c));
          run_op(env, c, op);
        end
        if (reqs_on(env, line, 0, D2hRdShared) != 1 || reqs_any(env, line, 0) != 1)
          env.model.error($sformatf(
                          "cache 0x%0h line 0x%0h: %0d requests for an allocating read and a hit",
                          alloc[c],
                          line,
                          reqs_any(
                              env, line, 0
                          )
                          ));
        // a non-allocating read of a cached line is a hit
        op = env.port_agent(c).make(0, paddr_of(line), 1, 5, AxiBurstIncr, 4'b0011,
                                    axi_id_t'(8'h3c));
        run_op(env, c, op);
        if (reqs_any(env, line, 0) != 1)
          env.model.error(
              $sformatf("line 0x%0h: non-allocating read of a cached line went to the host", line));
      end
      // a burst over two uncached lines
      begin
        line_addr_t line = line_at(env, 0, 30, 62);
        eng_op      op = env.port_agent(1).make(0, paddr_of(line), 3, 5, AxiBurstIncr, 4'b0010, 8'h3e);
        run_op(env, 1, op);
        if (reqs_on(env, line, 0, D2hRdCurr) != 1 || reqs_on(env, line + 1, 0, D2hRdCurr) != 1)
          env.model.error("two-line non-allocating burst did not send one RdCurr per line");
      end
      env.finish();
    endtask

    static task automatic t_noalloc_write(tb_env env);
      start_up(env);
      for (int i = 0; i < 12; i++) begin
        line_addr_t line = line_at(env, i % 4, 8 + i, 63);
        int         kind = i % 4;
        mask_t      mask = (kind == 1) ? mask_t'(tb_rand::next()) & 64'h0fff_ffff_ffff_fff0 : '1;
        bit         cur = (kind == 2);
        int         port = cur ? 1 : 0;
        d2h_req_opcode_e opcode = (kind == 1) ? D2hWrInv : (cur ? D2hWrCur : D2hItoMWr);
        eng_op      op;
        pin_req     r;
        env.cfg.split_pull_pct = (i < 6) ? 0 : 100;
        if (cur) begin
          env.set_port_part(port_of(env, 1), part_of(env, 1));
          env.set_policy(part_of(env, 1), 0, 1);
          env.cfg.allow_wrcur = 1;
        end
        if (kind == 3) begin
          // S copy dropped, then written as from I
          env.read_line(2, line, 1, op);
          mask = mask_t'(tb_rand::next()) | 64'h1;
          opcode = (mask == '1) ? D2hItoMWr : D2hWrInv;
        end
        env.write_bytes(port, line, tb_rand::line(), mask, 0, op);
        expect_resp(env, op, AxiRespOkay, "non-allocating write");
        if (cur) env.set_policy(part_of(env, 1), 0, 0);
        r = last_req(env, line, opcode);
        if (r == null || reqs_any(env, line, 0) != (kind == 3 ? 2 : 1)) begin
          env.model.error($sformatf("line 0x%0h: expected one %s", line, opcode.name()));
        end else if (!r.pull_data_seen) begin
          env.model.error($sformatf("line 0x%0h: %s finished without pull data", line, opcode.name()
                          ));
        end else if (r.pull_byte_en != mask) begin
          env.model.error($sformatf(
                          "line 0x%0h: %s byte enables %h, expected %h",
                          line,
                          opcode.name(),
                          r.pull_byte_en,
                          mask
                          ));
        end
        // not cached: the next read misses
        env.read_line(2, line, 1, op);
        if (reqs_any(env, line, 0) != (kind == 3 ? 3 : 2))
          env.model.error($sformatf(
                          "line 0x%0h: read after a non-allocating write did not miss", line));
      end
      // a non-allocating write to an owned line is a hit
      for (int i = 0; i < 4; i++) begin
        line_addr_t line = line_at(env, i % 4, 24 + i, 63);
        eng_op      op;
        env.write_bytes(0, line, tb_rand::line(), 64'hff, 1, op);
        env.write_bytes(1, line, tb_rand::line(), i % 2 == 0 ? '1 : 64'hff00, 0, op);
        if (reqs_any(env, line, 0) != 1)
          env.model.error($sformatf("line 0x%0h: write hit went to the host", line));
        env.read_line(2, line, 1, op);
      end
      // a burst over two lines sends one request per line
      begin
        line_addr_t line = line_at(env, 0, 30, 63);
        eng_op      op = env.port_agent(0).make(1, paddr_of(line), 3, 5, AxiBurstIncr, 4'b0011, 8'h0e);
        run_op(env, 0, op);
        expect_resp(env, op, AxiRespOkay, "two-line non-allocating write");
        if (reqs_on(env, line, 0, D2hItoMWr) != 1 || reqs_on(env, line + 1, 0, D2hItoMWr) != 1)
          env.model.error("two-line non-allocating burst did not send one ItoMWr per line");
        env.read_line(2, line, 1, op);
        env.read_line(2, line + 1, 1, op);
      end
      env.finish();
    endtask

    // ===========================================================================
    // Atomics
    // ===========================================================================
    static task automatic t_atomics_each(tb_env env);
      logic [5:0] atops[$];
      int         sizes[$];
      start_up(env);
      read_any_on(env, 1);
      for (int e = 0; e < 2; e++)
        for (int f = 0; f < 8; f++)
          for (int s = 0; s < 4; s++) begin
            atops.push_back({2'b01, 1'(e), 3'(f)});
            sizes.push_back(s);
            atops.push_back({2'b10, 1'(e), 3'(f)});
            sizes.push_back(s);
          end
      for (int s = 0; s < 4; s++) begin
        atops.push_back(6'b110000);
        sizes.push_back(s);
      end
      for (int s = 1; s < 6; s++) begin
        atops.push_back(6'b110001);
        sizes.push_back(s);
      end
      foreach (atops[i]) begin
        line_addr_t line = line_at(env, i % 4, 8 + (i / 4) % 24, 1000 + 2 * (i / 96));
        int         start_state = i % 4;   // 0 I, 1 S, 2 E, 3 M after the first atomic
        logic [PaddrWidth-1:0] addr = paddr_of(line) + PaddrWidth'(tb_rand::below(64 >> sizes[i]) << sizes[i]);
        int         owns;
        int         any_before;
        eng_op      op;
        for (int round = 0; round < 2; round++) begin
          logic [127:0] operand = {tb_rand::next(), tb_rand::next()};
          line_t        value;
          if (round == 0 && start_state == 1) begin
            env.cfg.rdany_s_pct = 100;
            env.read_line(1, line, 1, op);
          end
          if (round == 0 && start_state == 2) begin
            env.cfg.rdany_s_pct = 0;
            env.read_line(1, line, 1, op);
          end
          // compare equal on every other try
          if (atops[i] == 6'b110001 && tb_rand::chance(50) && env.model.current(line, value))
            for (int k = 0; k < (1 << sizes[i]) / 2; k++)
            operand[k*8+:8] = value[(int'(addr[5:0])+k)*8+:8];
          if (tb_rand::chance(30)) operand = 128'(tb_rand::below(4));
          owns       = count_of(env, D2hRdOwn);
          any_before = reqs_any(env, line, 0);
          op = env.port_agent(0).atomic(addr, atops[i], sizes[i], operand, {tb_rand::next(), tb_rand::next()},
                                      axi_id_t'('h80 + i % 8));
          run_op(env, 0, op);
          expect_resp(env, op, AxiRespOkay, "atomic");
          if (round == 0 && start_state != 2 && count_of(env, D2hRdOwn) != owns + 1)
            env.model.error($sformatf(
                            "%s: no RdOwn for an atomic on a line held %s",
                            op.name(),
                            start_state == 1 ? "S" : "I"
                            ));
          if ((round == 1 || start_state == 2) && reqs_any(env, line, 0) != any_before)
            env.model.error($sformatf("%s: atomic on an owned line went to the host", op.name()));
        end
        if (i % 8 == 0) env.read_line(2, line, 1, op);
      end
      env.finish();
    endtask

    // ===========================================================================
    // Test groups
    // ===========================================================================
    `include "tests_merge.svh"
    `include "tests_evict.svh"
    `include "tests_arb.svh"
    `include "tests_ecc.svh"
    `include "tests_stress.svh"
    `include "tests_cover.svh"
    `include "tests_rules.svh"
    `include "tests_bounds.svh"
    `include "tests_port_order.svh"
    `include "tests_model.svh"
    `include "tests_cover2.svh"
    `include "tests_pipe.svh"
    `include "tests_credit.svh"
    `include "tests_ready.svh"
    `include "tests_units_review.svh"
    `include "tests_pick.svh"
    `include "tests_replay.svh"
    `include "tests_limits.svh"
    `include "tests_boundary.svh"
    `include "tests_fill.svh"
    `include "tests_repairs.svh"
    `include "tests_varb.svh"
    `include "tests_vfill.svh"
    `include "tests_vpark.svh"
    `include "tests_vfill2.svh"
    `include "tests_vfree.svh"
    `include "tests_vkeep.svh"
    `include "tests_vcredit.svh"
    `include "tests_vkeep2.svh"
    `include "tests_vadv.svh"
    `include "tests_vkeep3.svh"

    // ===========================================================================
    // Selection
    // ===========================================================================
    static task automatic run_group_test(string name, tb_env env);
      bit found = 0;
      if (!found) run_limits_test(name, env, found);
      if (!found) run_merge_test(name, env, found);
      if (!found) run_evict_test(name, env, found);
      if (!found) run_arb_test(name, env, found);
      if (!found) run_ecc_test(name, env, found);
      if (!found) run_stress_test(name, env, found);
      if (!found) run_cover_test(name, env, found);
      if (!found) run_rules_test(name, env, found);
      if (!found) run_bounds_test(name, env, found);
      if (!found) run_port_order_test(name, env, found);
      if (!found) run_model_test(name, env, found);
      if (!found) run_cover2_test(name, env, found);
      if (!found) run_pipe_test(name, env, found);
      if (!found) run_credit_test(name, env, found);
      if (!found) run_ready_test(name, env, found);
      if (!found) run_units_review_test(name, env, found);
      if (!found) run_pick_test(name, env, found);
      if (!found) run_replay_test(name, env, found);
      if (!found) run_boundary_test(name, env, found);
      if (!found) run_fill_test(name, env, found);
      if (!found) run_repairs_test(name, env, found);
      if (!found) run_varb_test(name, env, found);
      if (!found) run_vfill_test(name, env, found);
      if (!found) run_vpark_test(name, env, found);
      if (!found) run_vfill2_test(name, env, found);
      if (!found) run_vfree_test(name, env, found);
      if (!found) run_vkeep_test(name, env, found);
      if (!found) run_vcredit_test(name, env, found);
      if (!found) run_vkeep2_test(name, env, found);
      if (!found) run_vadv_test(name, env, found);
      if (!found) run_vkeep3_test(name, env, found);
      if (!found) $fatal(1, "unknown test %s", name);
    endtask

    static task automatic run_test(string name, tb_env env);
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
        "snoop_parked_fill_queue": t_snoop_parked_fill_queue(env);
        "write_fill_victim":       t_write_fill_victim(env);
        "go_snoop_same_cycle":     t_go_snoop_same_cycle(env);
        "upgrade_snoop_race":      t_upgrade_snoop_race(env);
        "victim_rmw_busy":         t_victim_rmw_busy(env);
        "dr01_interlock":          t_dr01_interlock(env);
        "way_group_retry":         t_way_group_retry(env);
        "flush_addr":              t_flush_addr(env);
        "flush_partition":         t_flush_group(env, 0);
        "flush_all":               t_flush_group(env, 1);
        "csr_counters":            t_csr_counters(env);
        "go_i_read":               t_go_read(env, GoI);
        "go_err_read":             t_go_read(env, GoErr);
        "go_err_write":            t_go_err_write(env);
        "noalloc_read":            t_noalloc_read(env);
        "noalloc_write":           t_noalloc_write(env);
        "atomics_each":            t_atomics_each(env);
        default:                   run_group_test(name, env);
      endcase
    endtask

  endclass

endpackage
