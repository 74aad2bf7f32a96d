// -----------------------------------------------------------------------------
// tests_arb.svh : top-level tests of arbitration and partition shares
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int IsolationBound = 10;
  localparam int FairnessBound = 5;
  localparam int IsolationPorts = 8;
  localparam logic [7:0] IsolationWeight = 8'd4;
  localparam int IsolationReserve = 8;
  localparam line_addr_t IsolationBase = line_addr_t'(46'h200_0000);

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  static function automatic bit eight_ports(tb_env env, string test);
    if (env.cfg.num_ports >= IsolationPorts) return 1;
    env.model.error($sformatf(
                    "%s needs %0d ports, built with %0d", test, IsolationPorts, env.cfg.num_ports));
    return 0;
  endfunction

  // Deviation in percent of a measured figure from its expected value
  static function automatic real deviation(real seen, real expected);
    real dev;
    if (expected <= 0.0) return 100.0;
    dev = (seen - expected) / expected * 100.0;
    return dev < 0.0 ? -dev : dev;
  endfunction

  // Slowdown in percent of a latency (higher is worse) or a rate (lower is worse)
  static function automatic real slowdown(real alone, real shared, bit is_rate);
    if (alone <= 0.0) return 100.0;
    if (is_rate) return (1.0 - shared / alone) * 100.0;
    return (shared / alone - 1.0) * 100.0;
  endfunction

  static function automatic void set_gen(tb_env env, int port, int mode, line_addr_t base,
                                         int unsigned lines, int unsigned stride);
    env.ports[port].gen_mode      = mode;
    env.ports[port].gen_pct       = 100;
    env.ports[port].region_base   = base;
    env.ports[port].region_lines  = lines;
    env.ports[port].stream_stride = stride;
  endfunction

  // Latency samples and completed lines of a group of ports over a window
  static task automatic port_window(tb_env env, int first, int last, int cycles, output real p99,
                                    output real rate);
    longint lat[$];
    longint done_before = 0;
    longint done_after = 0;
    for (int p = first; p <= last; p++) begin
      env.ports[p].latency.delete();
      env.ports[p].keep_latency = 1;
      done_before += env.ports[p].lines_done;
    end
    env.wait_cycles(cycles);
    for (int p = first; p <= last; p++) begin
      env.ports[p].keep_latency = 0;
      foreach (env.ports[p].latency[i]) lat.push_back(env.ports[p].latency[i]);
      done_after += env.ports[p].lines_done;
    end
    p99  = percentile(lat, 99);
    rate = real'(done_after - done_before) / real'(cycles);
  endtask

  // Completions of each port over a window against its weighted share
  static task automatic share_window(tb_env env, int first, int last, logic [7:0] weights[8],
                                     int cycles, string label, output real worst);
    longint start_count[8];
    longint counts[8];
    real    total = 0.0;
    real    weight_sum = 0.0;
    worst = 0.0;
    for (int p = first; p <= last; p++) start_count[p] = env.ports[p].lines_done;
    env.wait_cycles(cycles);
    for (int p = first; p <= last; p++) begin
      counts[p] = env.ports[p].lines_done - start_count[p];
      total += real'(counts[p]);
      weight_sum += real'(weights[p] == 0 ? 8'd1 : weights[p]);
    end
    for (int p = first; p <= last; p++) begin
      real share = total * real'(weights[p] == 0 ? 8'd1 : weights[p]) / weight_sum;
      real dev = deviation(real'(counts[p]), share);
      $display("%s: port %0d weight %0d completions %0d share %0.1f deviation %0.2f%%", label, p,
               weights[p], counts[p], share, dev);
      if (dev > worst) worst = dev;
    end
  endtask

  // Partition A on ports 0 to 5 in way group 0, partition B on ports 6 and 7 in
  // way group 1, B's ports at the isolation weight. B's hits take tracker
  // credits too, so B keeps a reserve against A's misses.
  static task automatic isolation_setup(tb_env env);
    logic [7:0] weights[8];
    for (int p = 0; p < 8; p++) weights[p] = (p >= 6) ? IsolationWeight : 8'd1;
    for (int p = 0; p < 6; p++) env.set_port_part(p, 0);
    env.set_port_part(6, 1);
    env.set_port_part(7, 1);
    env.set_way_mask(0, 8'h0f);
    env.set_way_mask(1, 8'hf0);
    env.set_trackers(1, IsolationReserve, int'(env.cfg.num_trackers));
    env.set_weights(weights);
  endtask

  // B's sixteen lines, read once so they sit in B's ways
  static task automatic warm_b(tb_env env);
    for (int i = 0; i < 16; i++) begin
      eng_op op;
      env.read_line(6 + i % 2, IsolationBase + line_addr_t'(i), 1, op);
    end
  endtask

  static task automatic start_b(tb_env env);
    for (int p = 6; p < 8; p++) set_gen(env, p, 3, IsolationBase, 16, 1);
  endtask

  // ===========================================================================
  // A3: isolation of partition B from partition A
  // ===========================================================================
  static task automatic t_a3_isolation(tb_env env);
    real        p99_alone;
    real        rate_alone;
    real        p99_shared;
    real        rate_shared;
    real        p99_loss;
    real        rate_loss;
    line_addr_t pong = line_at(env, 1, 17, 70);
    if (!eight_ports(env, "a3_isolation")) env.finish(0, "built with fewer than eight ports");
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.max_reads     = 8;
    start_up(env);
    isolation_setup(env);
    warm_b(env);

    // B alone
    start_b(env);
    env.wait_cycles(1000);
    port_window(env, 6, 7, 20000, p99_alone, rate_alone);

    // A: streaming misses and the false-sharing ping-pong with the host CPU
    for (int p = 0; p < 4; p++)
      set_gen(env, p, 2, line_addr_t'(46'h300_0000) + line_addr_t'(p) * line_addr_t'(46'h10_0000),
              0, 1);
    for (int p = 4; p < 6; p++) begin
      set_gen(env, p, 4, pong, 2, 1);
      env.ports[p].gen_pct = 30;
    end
    env.host.cpu_enable     = 1;
    env.host.cpu_base       = pong;
    env.host.cpu_lines      = 2;
    env.host.cpu_stride     = 1;
    env.host.cpu_mask_limit = 64'hffff_0000_ffff_0000;
    env.host.cpu_write_pct  = 80;
    env.wait_cycles(1000);
    port_window(env, 6, 7, 20000, p99_shared, rate_shared);

    p99_loss  = slowdown(p99_alone, p99_shared, 0);
    rate_loss = slowdown(rate_alone, rate_shared, 1);
    $display("A3: p99 %0.1f -> %0.1f, bandwidth %0.4f -> %0.4f", p99_alone, p99_shared, rate_alone,
             rate_shared);
    env.measure("a3_p99_loss", p99_loss);
    env.measure("a3_bandwidth_loss", rate_loss);
    env.finish(p99_loss <= real'(IsolationBound) && rate_loss <= real'(IsolationBound), $sformatf(
               "partition B p99 %0.1f%% and bandwidth %0.1f%% worse than alone", p99_loss, rate_loss
               ));
  endtask

  // ===========================================================================
  // A4: completions per port against the weights
  // ===========================================================================
  static task automatic a4_phase(tb_env env, int ports, logic [7:0] weights[8], bit hits,
                                 int cycles, output real worst);
    string label = $sformatf(
        "a4 %s %s", hits ? "hits" : "misses", ports == 4 ? "4:2:1:1" : "equal"
    );
    env.set_weights(weights);
    for (int p = 0; p < ports; p++) begin
      if (hits) set_gen(env, p, 4, line_at(env, 0, 0, 90), 32, NumBanks);
      else
        set_gen(env, p, 2, line_addr_t'(46'h400_0000) + line_addr_t'(p) * line_addr_t'(46'h10_0000),
                env.ports[p].region_lines, 1);
    end
    env.wait_cycles(2000);
    share_window(env, 0, ports - 1, weights, cycles, label, worst);
    env.stop_traffic();
    env.wait_quiet(100000);
  endtask

  static task automatic t_a4_fairness(tb_env env);
    logic [7:0]  equal[8] = '{8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    logic [7:0]  ratio[8] = '{8'd4, 8'd2, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    real         phase[4];
    real         worst = 0.0;
    int unsigned window = 200000;
    void'($value$plusargs("A4_WINDOW=%d", window));
    if (window < 200000)
      $display("a4_fairness: window of %0d cycles, shorter than the target's", window);
    if (!eight_ports(env, "a4_fairness")) env.finish(0, "built with fewer than eight ports");
    env.cfg.valid_gap_max    = 0;
    env.cfg.ready_pct        = 100;
    env.cfg.max_reads        = 32;
    env.cfg.max_writes       = 16;
    fixed_host(env);
    env.watchdog_limit       = longint'(window) * 5 + 200000;
    env.hang_limit           = 50000;
    start_up(env);
    env.set_trackers(0, 0, 48);

    // write-hit lines of bank 0
    for (int i = 0; i < 32; i++) begin
      eng_op op;
      env.write_bytes(0, line_at(env, 0, 0, 90) + line_addr_t'(i * NumBanks), tb_rand::line(), '1,
                      1, op);
    end

    a4_phase(env, 8, equal, 0, int'(window), phase[0]);
    a4_phase(env, 4, ratio, 0, int'(window), phase[1]);
    a4_phase(env, 8, equal, 1, int'(window), phase[2]);
    a4_phase(env, 4, ratio, 1, int'(window), phase[3]);
    foreach (phase[i]) if (phase[i] > worst) worst = phase[i];
    $display(
        "A4: misses equal %0.2f%%, misses 4:2:1:1 %0.2f%%, hits equal %0.2f%%, hits 4:2:1:1 %0.2f%%",
        phase[0], phase[1], phase[2], phase[3]);
    env.measure("a4_fairness", worst);
    env.finish(worst <= real'(FairnessBound), $sformatf("a port was %0.2f%% off its share", worst));
  endtask

  // ===========================================================================
  // Tracker credits taken in weight order
  // ===========================================================================
  // Four ports of one partition at 4:2:1:1 stream misses against eight trackers
  static task automatic t_credit_order(tb_env env);
    logic [7:0] weights[8] = '{8'd1, 8'd1, 8'd4, 8'd2, 8'd1, 8'd1, 8'd1, 8'd1};
    int         part = part_of(env, 3);
    real        worst;
    longint     full_before;
    longint     full_after;
    if (!eight_ports(env, "credit_order")) env.finish(0, "built with fewer than eight ports");
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.max_reads     = 32;
    fixed_host(env);
    start_up(env);
    for (int p = 2; p < 6; p++) env.set_port_part(p, part);
    env.set_trackers(part, 0, 8);
    env.set_weights(weights);
    for (int p = 2; p < 6; p++)
      set_gen(env, p, 2, line_addr_t'(46'h500_0000) + line_addr_t'(p) * line_addr_t'(46'h10_0000),
              0, 1);
    env.wait_cycles(2000);
    env.read_counter(part, CountFull, full_before);
    share_window(env, 2, 5, weights, 60000, "credit_order", worst);
    env.read_counter(part, CountFull, full_after);
    $display("CREDIT: worst deviation %0.2f%%, tracker-full cycles %0d", worst,
             full_after - full_before);
    if (full_after == full_before)
      env.model.error("the partition never ran short of tracker credits");
    env.measure("credit_order", worst);
    env.finish(worst <= real'(FairnessBound), $sformatf(
               "a port was %0.2f%% off its credit share", worst));
  endtask

  // ===========================================================================
  // Deficit kept by a port held at the same-line interlock
  // ===========================================================================
  // Ports 0 and 1 write parts of the same two lines, so each waits on the
  // other's read-modify-write. Ports 2 to 7 flood the same bank with read hits
  // in the other way group, so only the lookup slot is shared.
  static task automatic t_deficit_reload(tb_env env);
    logic [7:0] weights[8] = '{8'd4, 8'd4, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    line_addr_t pair = line_at(env, 0, 8, 120);
    line_addr_t reads = line_at(env, 0, 16, 121);
    real        p99_alone;
    real        rate_alone;
    real        p99_shared;
    real        rate_shared;
    real        rate_loss;
    if (!eight_ports(env, "deficit_reload")) env.finish(0, "built with fewer than eight ports");
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.max_reads     = 8;
    env.cfg.max_writes    = 8;
    start_up(env);
    env.set_port_part(0, part_of(env, 1));
    env.set_port_part(1, part_of(env, 1));
    for (int p = 2; p < 8; p++) env.set_port_part(p, part_of(env, 2));
    env.set_way_mask(part_of(env, 1), 8'h0f);
    env.set_way_mask(part_of(env, 2), 8'hf0);
    env.set_weights(weights);
    for (int i = 0; i < 2; i++) begin
      eng_op op;
      env.write_bytes(0, pair + line_addr_t'(i * NumBanks), tb_rand::line(), '1, 1, op);
    end
    for (int i = 0; i < 16; i++) begin
      eng_op op;
      env.read_line(2, reads + line_addr_t'(i * NumBanks), 1, op);
    end

    // the interlocked pair alone, then beside the read flood
    for (int p = 0; p < 2; p++) set_gen(env, p, 4, pair, 2, NumBanks);
    env.wait_cycles(1000);
    port_window(env, 0, 1, 20000, p99_alone, rate_alone);
    for (int p = 2; p < 8; p++) set_gen(env, p, 3, reads, 16, NumBanks);
    env.wait_cycles(1000);
    port_window(env, 0, 1, 20000, p99_shared, rate_shared);

    rate_loss = slowdown(rate_alone, rate_shared, 1);
    $display("RELOAD: bandwidth %0.4f -> %0.4f, p99 %0.1f -> %0.1f", rate_alone, rate_shared,
             p99_alone, p99_shared);
    env.measure("deficit_reload", rate_loss);
    env.finish(rate_loss <= real'(IsolationBound), $sformatf(
               "interlocked ports lost %0.1f%% of their writes beside the flood", rate_loss));
  endtask

  // ===========================================================================
  // A tracker's write beside ports waiting for credit
  // ===========================================================================
  // In each round port 0 at weight 1 takes every tracker of its partition
  // with partial-write and atomic misses, then ports 1 to 3 at weight 3 queue
  // for credit with their deficit unspent. The writes must still reach the
  // cache, which frees the credits the other ports wait for.
  static task automatic t_tracker_write_wait(tb_env env);
    logic [7:0] weights[8] = '{8'd1, 8'd3, 8'd3, 8'd3, 8'd1, 8'd1, 8'd1, 8'd1};
    int         part = part_of(env, 2);
    int         done = 0;
    longint     worst = 0;
    longint     reads_before[4];
    if (!eight_ports(env, "tracker_write_wait")) env.finish(0, "built with fewer than eight ports");
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.max_reads     = 4;
    env.cfg.lat_min       = 20;
    env.cfg.lat_max       = 60;
    start_up(env);
    for (int p = 0; p < 4; p++) env.set_port_part(p, part);
    env.set_trackers(part, 0, 4);
    env.set_weights(weights);
    for (int p = 1; p < 4; p++) reads_before[p] = env.ports[p].reads_done;

    for (int round = 0; round < 16; round++) begin
      eng_op ops[$];

      // readers drained, so the writes take every credit
      for (int p = 1; p < 4; p++) env.ports[p].gen_mode = 0;
      for (int p = 1; p < 4; p++) while (env.ports[p].outstanding() != 0) env.wait_cycles(1);

      for (int k = 0; k < 4; k++) begin
        line_addr_t line = line_at(env, k, 20 + round, 130 + k);
        eng_op      op;
        if (k == 3)
          op = env.ports[0].atomic(
              paddr_of(
                  line
              ) + PaddrWidth'(32'(8 * (round % 8))),
              6'b100000,
              3,
              128'(round + 1),
              '0,
              axi_id_t'('h0c)
          );
        else
          op = env.ports[0].write_bytes(
              line, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1, axi_id_t'('h08 + k)
          );
        env.ports[0].push(op);
        ops.push_back(op);
      end
      env.wait_cycles(12);

      // readers queue for credit behind the writes
      for (int p = 1; p < 4; p++)
      set_gen(env, p, 2, line_addr_t'(46'h600_0000) + line_addr_t'(p) * line_addr_t'(46'h10_0000),
              env.ports[p].region_lines, 1);
      foreach (ops[i]) env.wait_op(ops[i], 5000);
      foreach (ops[i]) begin
        longint took = ops[i].t_end - ops[i].t_addr;
        expect_resp(env, ops[i], AxiRespOkay, "write beside ports waiting for credit");
        if (took > worst) worst = took;
        done++;
      end
    end
    env.wait_cycles(500);
    for (int p = 1; p < 4; p++)
      if (env.ports[p].reads_done == reads_before[p])
        env.model.error($sformatf("port %0d completed no read beside the writes", p));
    $display("WRITE_WAIT: %0d writes and atomics, longest %0d cycles", done, worst);
    env.measure("tracker_write_wait", real'(worst));
    env.finish();
  endtask

  // ===========================================================================
  // Partition flush beside another partition's hits
  // ===========================================================================
  static task automatic t_flush_beside_hits(tb_env env);
    real    p99_alone;
    real    rate_alone;
    real    p99_flush;
    real    rate_flush;
    real    p99_loss;
    int     flushes = 0;
    bit     stop = 0;
    bit     looping = 1;
    longint last_busy;
    longint done_at;
    if (!eight_ports(env, "flush_beside_hits")) env.finish(0, "built with fewer than eight ports");
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.max_reads     = 8;
    start_up(env);
    isolation_setup(env);

    // lines of A for the first walk to evict
    for (int i = 0; i < 64; i++) begin
      eng_op op;
      if (i % 2 == 0) env.read_line(i % 6, line_at(env, i % 4, i / 4, 140), 1, op);
      else env.write_bytes(i % 6, line_at(env, i % 4, i / 4, 140), tb_rand::line(), '1, 1, op);
    end
    warm_b(env);

    start_b(env);
    env.wait_cycles(1000);
    port_window(env, 6, 7, 10000, p99_alone, rate_alone);

    // A is flushed back to back for the whole window
    env.model.noalloc_window = 1;
    fork
      while (!stop) begin
        env.start_flush(FlushPartition, 0, '0);
        env.wait_flush(last_busy, done_at);
        flushes++;
      end
      looping = 0;
    join_none
    env.wait_cycles(200);
    port_window(env, 6, 7, 10000, p99_flush, rate_flush);
    stop = 1;
    while (looping) env.wait_cycles(1);
    env.wait_cycles(2000);
    env.model.noalloc_window = 0;

    p99_loss = slowdown(p99_alone, p99_flush, 0);
    $display("FLUSH: p99 %0.1f -> %0.1f, bandwidth %0.4f -> %0.4f, %0d flushes", p99_alone,
             p99_flush, rate_alone, rate_flush, flushes);
    if (flushes < 2) env.model.error($sformatf("only %0d flushes ran in the window", flushes));
    env.measure("flush_beside_hits", p99_loss);
    env.finish(p99_loss <= real'(IsolationBound), $sformatf(
               "partition B p99 %0.1f%% worse during flushes", p99_loss));
  endtask

  // ===========================================================================
  // Only the highest ports issue
  // ===========================================================================
  // Ports 0 to 4 stay idle from reset, so a round-robin search that wraps
  // short of the top ports never finds a requester.
  static task automatic high_ports_batch(tb_env env, int ports[$], int count, int tag);
    eng_op ops[$];
    foreach (ports[i]) begin
      int port = ports[i];
      for (int k = 0; k < count; k++) begin
        line_addr_t line = line_at(env, k % 4, 4 * port + k % 4, tag + k / 4);
        eng_op      op;
        case (k % 3)
          0:       op = env.ports[port].read_line(line, 1, axi_id_t'(port * 16 + k % 4));
          1:       op = env.ports[port].write_bytes(line, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1,
                                                    axi_id_t'(port * 16 + 4 + k % 4));
          default: op = env.ports[port].read_line(line, 0, axi_id_t'(port * 16 + 8 + k % 4));
        endcase
        env.ports[port].push(op);
        ops.push_back(op);
      end
    end
    foreach (ops[i]) env.wait_op(ops[i], 3000);
    foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "request of a high port");
  endtask

  static task automatic t_high_ports_only(tb_env env);
    int    top = int'(env.cfg.num_ports) - 1;
    int    ports[$];
    if (top < 3) env.finish(0, "built with fewer than four ports");
    env.hang_limit = 3000;
    start_up(env);

    ports = '{top};
    high_ports_batch(env, ports, 12, 150);
    ports = '{top - 2};
    high_ports_batch(env, ports, 12, 154);
    ports = '{top - 2, top - 1, top};
    high_ports_batch(env, ports, 24, 158);
    ports = '{top - 1};
    high_ports_batch(env, ports, 12, 166);

    // random traffic on the three ports
    for (int p = top - 2; p <= top; p++) begin
      env.ports[p].gen_mode     = 1;
      env.ports[p].gen_pct      = 60;
      env.ports[p].region_base  = line_at(env, 0, 0, 170);
      env.ports[p].group_lines  = 16;
      env.ports[p].group_stride = env.cfg.bank_sets * NumBanks;
      env.ports[p].region_lines = 16 * 6;
    end
    env.wait_cycles(8000);
    env.stop_traffic();
    env.wait_quiet(5000);
    for (int p = 0; p < top - 2; p++)
      if (env.ports[p].reads_done + env.ports[p].writes_done != 0)
        env.model.error($sformatf("idle port %0d completed a request", p));
    $display("HIGH_PORTS: port %0d %0d, port %0d %0d, port %0d %0d completions", top - 2,
             env.ports[top-2].lines_done, top - 1, env.ports[top-1].lines_done, top,
             env.ports[top].lines_done);
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_arb_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "a3_isolation":       t_a3_isolation(env);
      "a4_fairness":        t_a4_fairness(env);
      "credit_order":       t_credit_order(env);
      "deficit_reload":     t_deficit_reload(env);
      "tracker_write_wait": t_tracker_write_wait(env);
      "flush_beside_hits":  t_flush_beside_hits(env);
      "high_ports_only":    t_high_ports_only(env);
      default:              found = 0;
    endcase
  endtask
