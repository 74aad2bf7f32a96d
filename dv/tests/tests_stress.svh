// -----------------------------------------------------------------------------
// tests_stress.svh : random traffic on a few shared lines
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Random merge traffic
  // ===========================================================================
  // Bytes 0 to 7 of every even line are a counter that only AtomicLoad ADD of
  // one changes, so a lost or doubled atomic shows in the loaded values.
  localparam mask_t CounterBytes = 64'hff;

  class merge_traffic;
    tb_env      env;
    line_addr_t lines[$];
    eng_op      counter_ops[$];
    host_txn    snoops[$];
    int         atomics_sent;
    int         snoops_sent;

    function new(tb_env test_env, line_addr_t base, int count);
      env = test_env;
      for (int i = 0; i < count; i++) lines.push_back(base + line_addr_t'(i));
    endfunction

    function bit is_counter(int index);
      return index % 2 == 0;
    endfunction

    function void issue(int port);
      eng_agent    agent = env.ports[port];
      int          index = int'(tb_rand::below(lines.size()));
      line_addr_t  line = lines[index];
      int unsigned pick = tb_rand::below(100);
      bit          alloc = !tb_rand::chance(10);
      axi_id_t     id;
      eng_op       op;

      // reads of one line, or of two neighbours
      if (pick < 45) begin
        if (agent.reads_open() >= int'(env.cfg.max_reads)) return;
        id = axi_id_t'(port * 16 + int'(tb_rand::below(4)));
        if (tb_rand::chance(15) && index + 1 < lines.size())
          op = agent.make(
              0, paddr_of(line) + 32, 2, 5, AxiBurstIncr, alloc ? 4'b1111 : 4'b0011, id
          );
        else op = agent.read_line(line, alloc, id);
        agent.push(op);
        return;
      end

      // partial and full-line writes, counters left alone
      if (pick < 80) begin
        mask_t mask = tb_rand::chance(
            30
        ) ? '1 : mask_t'(tb_rand::next()) & mask_t'(tb_rand::next() | 64'h0f0f);
        if (agent.writes_open() >= int'(env.cfg.max_writes)) return;
        if (is_counter(index)) mask &= ~CounterBytes;
        if (mask == '0) mask = 64'h100;
        id = axi_id_t'(port * 16 + 4 + int'(tb_rand::below(4)));
        agent.push(agent.write_bytes(line, tb_rand::line(), mask, alloc, id));
        return;
      end

      // atomics that return the old value
      id = axi_id_t'(128 + port * 8 + int'(tb_rand::below(8)));
      if (agent.writes_open() >= int'(env.cfg.max_writes) || agent.id_busy(id)) return;
      if (is_counter(index) && tb_rand::chance(50)) begin
        op = agent.atomic(paddr_of(line), 6'b100000, 3, 128'd1, '0, id);
        counter_ops.push_back(op);
      end else begin
        int unsigned kind = tb_rand::below(3);
        int          size = int'(tb_rand::below(4));
        logic [5:0]  atop;
        int unsigned first;
        int unsigned offset;
        case (kind)
          0: atop = {2'b10, 1'(tb_rand::below(2)), 3'(tb_rand::below(8))};
          1: atop = 6'b110000;
          default: begin
            atop = 6'b110001;
            size = 1 + int'(tb_rand::below(5));
          end
        endcase
        // aligned to the outbound size and clear of the counter
        first  = (size > 3) ? 1 : (8 >> size);
        offset = (first + tb_rand::below((64 >> size) - first)) << size;
        op = agent.atomic(paddr_of(line) + PaddrWidth'(offset), atop, size,
                          tb_rand::chance(50) ? 128'(tb_rand::below(4)) : {tb_rand::next(), tb_rand::next()},
                          {tb_rand::next(), tb_rand::next()}, id);
      end
      op.amo_free = 1;
      agent.push(op);
      atomics_sent++;
    endfunction

    // Snoops queue behind the host's own work on the line
    function void snoop();
      line_addr_t line = lines[tb_rand::below(lines.size())];
      int unsigned pick = tb_rand::below(3);
      for (int i = snoops.size() - 1; i >= 0; i--) if (snoops[i].done) snoops.delete(i);
      if (snoops.size() >= 3) return;
      snoops.push_back(env.host.snoop(line, pick == 0 ? SnpData : (pick == 1 ? SnpInv : SnpCur)));
      snoops_sent++;
    endfunction
  endclass

  // Loaded counter values must step by one from the start value
  static function automatic void check_counters(tb_env env, merge_traffic traffic,
                                                logic [63:0] start[line_addr_t],
                                                ref int performed[line_addr_t]);
    logic [63:0] loaded[line_addr_t][$];
    foreach (traffic.counter_ops[i]) begin
      eng_op op = traffic.counter_ops[i];
      if (op.bresp != AxiRespOkay) continue;
      loaded[line_of(op.aw.addr)].push_back(op.rdata[0][63:0]);
    end
    foreach (start[line]) performed[line] = 0;
    foreach (loaded[line]) begin
      loaded[line].sort();
      performed[line] = loaded[line].size();
      foreach (loaded[line][k])
      if (loaded[line][k] != start[line] + 64'(k)) begin
        env.model.error($sformatf(
                        "counter of line 0x%0h: load %0d of %0d returned %0d, expected %0d",
                        line,
                        k,
                        loaded[line].size(),
                        loaded[line][k] - start[line],
                        k
                        ));
        break;
      end
    end
  endfunction

  static task automatic t_random_merge(tb_env env);
    int unsigned  cycles = 30000;
    int           count = 8 + int'(tb_rand::below(9));
    line_addr_t   base = line_at(env, 0, 48, 1210);
    merge_traffic traffic = new(env, base, count);
    logic [63:0]  start[line_addr_t];
    int           performed[line_addr_t];
    void'($value$plusargs("CYCLES=%d", cycles));

    // host answers
    env.cfg.go_i_pct       = 6;
    env.cfg.go_err_pct     = 3;
    env.cfg.go_i_own_pct   = 8;
    env.cfg.go_err_own_pct = 3;
    env.cfg.go_err_wr_pct  = 2;
    env.cfg.go_err_ev_pct  = 0;
    env.cfg.go_m_pct       = 30;
    env.cfg.order_mode     = 0;
    env.cfg.lat_min        = 4 + tb_rand::below(20);
    env.cfg.lat_max        = env.cfg.lat_min + 40 + tb_rand::below(120);
    env.cfg.credit_sparse  = tb_rand::chance(30);
    env.watchdog_limit     = 100000;
    start_up(env);
    foreach (traffic.lines[i]) begin
      line_t value;
      if (!env.model.current(traffic.lines[i], value))
        env.model.tb_error($sformatf("line 0x%0h has no single value at the start", traffic.lines[i]
                           ));
      if (traffic.is_counter(i)) start[traffic.lines[i]] = value[63:0];
    end
    cpu_traffic(env, base, 1);
    env.host.cpu_lines      = count;
    env.host.cpu_mask_limit = ~CounterBytes;
    $display("%s: %0d lines from 0x%0h, host latency %0d to %0d", env.test_name, count, base,
             env.cfg.lat_min, env.cfg.lat_max);

    // traffic
    for (int unsigned c = 0; c < cycles; c++) begin
      foreach (env.ports[p]) if (tb_rand::chance(20)) traffic.issue(p);
      if (tb_rand::chance(2)) traffic.snoop();
      env.wait_cycles(1);
    end
    env.stop_traffic();
    env.wait_quiet();

    // every line back in host memory
    foreach (traffic.lines[i]) begin
      host_txn t = env.host.snoop(traffic.lines[i], SnpInv);
      env.wait_txn(t);
    end
    foreach (traffic.lines[i]) begin
      line_addr_t line = traffic.lines[i];
      line_t      value = env.host.host_value(line);
      void'(env.model.check_bytes(line, value, '1, env.cycle, env.cycle, 1, "final host memory"));
    end
    check_counters(env, traffic, start, performed);
    foreach (start[line]) begin
      line_t value = env.host.host_value(line);
      if (value[63:0] != start[line] + 64'(performed[line]))
        env.model.error($sformatf(
                        "counter of line 0x%0h: host memory %0d above the start, %0d atomics performed",
                        line,
                        value[63:0] - start[line],
                        performed[line]
                        ));
    end

    $display(
        "%s: %0d merges, %0d GO-I re-issues, %0d snoops (%0d hits, %0d on a tracker), %0d atomics",
        env.test_name, env.model.merges, env.model.reissues, traffic.snoops_sent,
        env.model.snoop_hits, env.model.tracker_snoops, traffic.atomics_sent);
    env.finish(
        env.model.merges > 0 && env.model.reissues > 0 && env.model.snoop_hits > 0 &&
               env.model.tracker_snoops > 0,
        $sformatf(
        "%0d merges, %0d GO-I re-issues, %0d snoop hits, %0d snoops on a tracker",
        env.model.merges,
        env.model.reissues,
        env.model.snoop_hits,
        env.model.tracker_snoops
        ));
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_stress_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "random_merge": t_random_merge(env);
      default:        found = 0;
    endcase
  endtask
