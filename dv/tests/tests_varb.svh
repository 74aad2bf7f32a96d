// -----------------------------------------------------------------------------
// tests_varb.svh : interlock bounds, credit shares and snoops under contention
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int ContentionWarmup = 1000;
  localparam int ContentionWindow = 20000;
  localparam int ContentionShareWarmup = 3000;
  localparam int ContentionShareWindow = 20000;
  localparam int ContentionHostMin = 5;
  localparam int ContentionHostMax = 60;
  localparam int ContentionSnoopBound = 40;
  localparam int ContentionSnoopsMin = 50;
  localparam int ContentionHitBound = 10;
  localparam int ContentionHotLines = 16;
  localparam int ContentionHitPct = 50;
  localparam int ContentionHitIds = 4;
  localparam int ContentionHoldPeriod = 240;
  localparam int ContentionHoldLength = 24;
  localparam int ContentionReads = 32;
  localparam int ContentionFloodLines = 16;
  localparam int ContentionPairSet = 8;
  localparam int ContentionFloodSet = 10;

  localparam line_addr_t ContentionStreamBase = line_addr_t'(46'h700_0000);
  localparam line_addr_t ContentionHotBase = line_addr_t'(46'h780_0000);

  // per-cycle traffic of the share runs: mixed hit and miss streams, R holds
  static bit          contention_mixed[8];
  static line_addr_t  contention_next[8];
  static int          contention_held = -1;

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  static function automatic line_addr_t contention_hot(int port, int index);
    return ContentionHotBase + line_addr_t'(32'(port * 64 + index));
  endfunction

  // One cycle of the streams that the generator modes do not offer
  static task automatic contention_step(tb_env env);
    foreach (env.ports[p]) begin
      eng_agent agent = env.ports[p];
      if (p < 8 && contention_mixed[p] && agent.reads_open() < int'(env.cfg.max_reads)) begin
        line_addr_t line;
        int         id;
        if (tb_rand::chance(ContentionHitPct)) begin
          line = contention_hot(p, int'(tb_rand::below(ContentionHotLines)));
          id   = agent.id_base + ContentionHitIds + int'(tb_rand::below(ContentionHitIds));
        end else begin
          line = contention_next[p];
          id   = agent.id_base + int'(tb_rand::below(ContentionHitIds));
          contention_next[p] += line_addr_t'(1);
        end
        agent.push(agent.read_line(line, 1, axi_id_t'(id)));
      end
    end
    if (contention_held >= 0)
      env.ports[contention_held].hold_r = (env.cycle % longint'(ContentionHoldPeriod)) < longint'(ContentionHoldLength);
  endtask

  static task automatic contention_run(tb_env env, int cycles);
    repeat (cycles) begin
      contention_step(env);
      env.wait_cycles(1);
    end
  endtask

  static task automatic contention_quiet(tb_env env);
    foreach (contention_mixed[p]) contention_mixed[p] = 0;
    if (contention_held >= 0) env.ports[contention_held].hold_r = 0;
    contention_held = -1;
    env.stop_traffic();
    env.wait_quiet(100000);
  endtask

  // Worst deviation of each port's completions from its weighted share
  static function automatic real contention_share(longint counts[8], int first, int last,
                                                  logic [7:0] weights[8], string label);
    real total = 0.0;
    real weight_sum = 0.0;
    real worst = 0.0;
    for (int p = first; p <= last; p++) begin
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
    return worst;
  endfunction

  // ===========================================================================
  // Interlocked partial writes against the stated bound
  // ===========================================================================
  // Writers share one or two lines of bank 0 in way group 0, each a partial
  // write hit, so every writer has N = writers - 1 other ports on its lines.
  // The other ports read resident lines of the same bank in way group 1. The
  // case is picked by +INTERLOCK or by the seed.
  static task automatic t_bound_interlock_ports(tb_env env);
    logic [7:0] weights[8] = '{8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    int         seed = test_seed();
    bit         reduced = env.cfg.num_ports < 8;
    int         ports = int'(env.cfg.num_ports);
    int         variant;
    int         writers;
    int         writes;
    int         lines;
    int         flood_weight;
    int         others;
    int         bound;
    line_addr_t pair = line_at(env, 0, ContentionPairSet, 130);
    line_addr_t flood = line_at(env, 0, ContentionFloodSet, 131);
    longint     lat[$];
    longint     worst = 0;
    longint     worst_at = 0;
    int         worst_port = -1;

    variant = reduced ? seed % 3 : seed % 8;
    void'($value$plusargs("INTERLOCK=%d", variant));
    if (reduced) begin
      writers = 2;
      writes  = variant == 0 ? 1 : (variant == 1 ? 4 : 8);
      lines   = 1 + seed % 2;
      for (int p = 0; p < 2; p++) weights[p] = 8'(tb_rand::range(1, 4));
      flood_weight = 1;
    end else begin
      case (variant)
        0: begin
          writers = 2;
          writes = 1;
          lines = 1;
          flood_weight = 8;
        end
        1: begin
          writers = 2;
          writes = 4;
          lines = 2;
          weights[1] = 8'd3;
          flood_weight = int'(tb_rand::range(1, 4));
        end
        2: begin
          writers = 3;
          writes = 8;
          lines = 2;
          weights[0] = 8'd8;
          flood_weight = 4;
        end
        3: begin
          writers = 4;
          writes = 4;
          lines = 1;
          for (int p = 0; p < 4; p++) weights[p] = 8'(p + 1);
          flood_weight = 2;
        end
        4: begin
          writers = 8;
          writes = 2;
          lines = 2;
          for (int p = 0; p < 8; p++) weights[p] = 8'(tb_rand::range(1, 8));
          flood_weight = 1;
        end
        6: begin
          writers = 8;
          writes = 2;
          lines = 2;
          flood_weight = 1;
        end
        7: begin
          writers = 3;
          writes = 8;
          lines = 2;
          flood_weight = 1;
        end
        default: begin
          writers = 4;
          writes = 1;
          lines = 1;
          weights[0] = 8'd0;
          weights[1] = 8'd0;
          weights[2] = 8'd5;
          flood_weight = 3;
        end
      endcase
    end
    for (int p = writers; p < ports; p++) weights[p] = 8'(flood_weight);
    others = writers - 1;
    bound  = interlock_bound(writes, others, turn_lookups(weights, ports));

    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.max_reads     = 8;
    env.cfg.max_writes    = writes;
    start_up(env);
    for (int p = 0; p < ports; p++)
      env.set_port_part(p, p < writers ? part_of(env, 1) : part_of(env, 2));
    if (!reduced) begin
      env.set_way_mask(part_of(env, 1), 8'h0f);
      env.set_way_mask(part_of(env, 2), 8'hf0);
    end
    env.set_weights(weights);
    for (int i = 0; i < lines; i++) begin
      eng_op op;
      env.write_bytes(0, pair + line_addr_t'(i * NumBanks), tb_rand::line(), '1, 1, op);
    end
    if (writers < ports)
      for (int i = 0; i < ContentionFloodLines; i++) begin
        eng_op op;
        env.read_line(writers, flood + line_addr_t'(i * NumBanks), 1, op);
      end
    $display(
        "INTERLOCK case %0d: %0d writers on %0d lines, W = %0d, N = %0d, weights %0d %0d %0d %0d %0d %0d %0d %0d, bound %0d",
        variant, writers, lines, writes, others, weights[0], weights[1], weights[2], weights[3],
        weights[4], weights[5], weights[6], weights[7], bound);

    // Writers beside the read flood
    for (int p = 0; p < writers; p++) set_gen(env, p, 4, pair, lines, NumBanks);
    for (int p = writers; p < ports; p++) set_gen(env, p, 3, flood, ContentionFloodLines, NumBanks);
    env.wait_cycles(ContentionWarmup);
    for (int p = 0; p < writers; p++) begin
      env.ports[p].latency.delete();
      env.ports[p].keep_latency = 1;
    end
    env.wait_cycles(ContentionWindow);
    for (int p = 0; p < writers; p++) begin
      env.ports[p].keep_latency = 0;
      foreach (env.ports[p].latency[i]) begin
        lat.push_back(env.ports[p].latency[i]);
        if (env.ports[p].latency[i] > worst) begin
          worst      = env.ports[p].latency[i];
          worst_port = p;
        end
      end
    end
    worst_at = env.cycle;

    // Lines read back against the model
    env.stop_traffic();
    env.wait_quiet();
    for (int i = 0; i < lines; i++) begin
      eng_op op;
      env.read_line(0, pair + line_addr_t'(i * NumBanks), 1, op);
    end
    $display(
        "INTERLOCK case %0d: %0d writes, p99 %0.1f, worst %0d cycles (port %0d, window ending %0d), bound %0d",
        variant, lat.size(), percentile(lat, 99), worst, worst_port, worst_at, bound);
    env.measure("bound_interlock_ports", real'(worst));
    if (lat.size() < writers * 10)
      env.model.error($sformatf("only %0d writes completed on the interlocked ports", lat.size()));
    env.finish(worst <= longint'(bound), $sformatf(
               "case %0d: an interlocked write of port %0d took %0d cycles, above %0d",
               variant,
               worst_port,
               worst,
               bound
               ));
  endtask

  // ===========================================================================
  // Tracker credits of a short partition against the weights
  // ===========================================================================
  // Ports 0 up of partition 0 keep 32 reads open against a host at 144 cycles
  // while the partition is short of tracker credits, by its pool cap or by a
  // shared pool emptied by another partition's reserve. The case is picked by
  // +SHARE or by the seed.
  static task automatic t_credit_share_weights(tb_env env);
    logic   [7:0] weights[8] = '{8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    logic   [7:0] start_weights[8];
    string        variant;
    int           seed = test_seed();
    bit           reduced = env.cfg.num_ports < 8 || env.cfg.num_partitions < 2;
    int           last = 2;
    int           cap = 12;
    int           reserve_other = 0;
    bit           rewrite = 0;
    bit           mixed = 0;
    int           held = -1;
    int unsigned  warmup = ContentionShareWarmup;
    int unsigned  window = ContentionShareWindow;
    longint       full_before;
    longint       full_after;
    longint       start_count[8];
    longint       counts[8];
    real          worst;
    logic  [63:0] weight_bytes;

    if (!$value$plusargs("SHARE=%s", variant)) begin
      if (reduced)
        case (seed % 5)
          0: variant = "small_cap";
          1: variant = "small_pool";
          2: variant = "small_mixed";
          3: variant = "small_held";
          default: variant = "small_rewrite";
        endcase
      else
        case (seed % 6)
          0: variant = "three_cap";
          1: variant = "four_pool";
          2: variant = "rewrite";
          3: variant = "mixed";
          4: variant = "held";
          default: variant = "eight";
        endcase
    end
    void'($value$plusargs("SHARE_WARMUP=%d", warmup));
    void'($value$plusargs("SHARE_WINDOW=%d", window));

    case (variant)
      "three_cap": begin
        weights[0] = 8'd5;
        weights[1] = 8'd2;
        weights[2] = 8'd1;
      end
      "four_pool": begin
        last = 3;
        weights[0] = 8'd1;
        weights[1] = 8'd2;
        weights[2] = 8'd3;
        weights[3] = 8'd6;
        cap = 255;
        reserve_other = int'(env.cfg.num_trackers) - 16;
      end
      "rewrite": begin
        weights[0] = 8'd2;
        weights[1] = 8'd1;
        weights[2] = 8'd4;
        rewrite = 1;
      end
      "mixed": begin
        weights[0] = 8'd4;
        weights[1] = 8'd1;
        weights[2] = 8'd2;
        mixed = 1;
      end
      "held": begin
        weights[0] = 8'd3;
        weights[1] = 8'd2;
        weights[2] = 8'd1;
        held = 0;
      end
      "eight": begin
        last = 7;
        weights = '{8'd8, 8'd1, 8'd2, 8'd1, 8'd4, 8'd1, 8'd1, 8'd2};
        cap = 24;
      end
      "small_cap": begin
        last = 1;
        weights[0] = 8'd5;
        weights[1] = 8'd1;
      end
      "small_pool": begin
        last = 1;
        weights[0] = 8'd3;
        weights[1] = 8'd2;
        cap = 255;
      end
      "small_mixed": begin
        last = 1;
        weights[0] = 8'd2;
        weights[1] = 8'd1;
        cap = 8;
        mixed = 1;
      end
      "small_held": begin
        last = 1;
        weights[0] = 8'd1;
        weights[1] = 8'd3;
        held = 1;
      end
      "small_rewrite": begin
        last = 1;
        weights[0] = 8'd4;
        weights[1] = 8'd1;
        rewrite = 1;
      end
      default: env.model.error($sformatf("unknown share case %s", variant));
    endcase
    void'($value$plusargs("SHARE_CAP=%d", cap));
    if ($value$plusargs("SHARE_WEIGHTS=%h", weight_bytes))
      for (int p = 0; p < 8; p++) weights[p] = weight_bytes[8*p+:8];
    if (last >= int'(env.cfg.num_ports)) begin
      env.model.error($sformatf("case %s needs %0d ports", variant, last + 1));
      last = int'(env.cfg.num_ports) - 1;
    end
    if (reserve_other > 0 && env.cfg.num_partitions < 2)
      env.model.error($sformatf("case %s needs a second partition", variant));

    fixed_host(env);
    env.cfg.max_reads = ContentionReads;
    start_up(env);
    if (reserve_other > 0 && env.cfg.num_partitions >= 2)
      env.set_trackers(1, reserve_other, int'(env.cfg.num_trackers));
    env.set_trackers(0, 0, cap);
    start_weights = weights;
    if (rewrite) foreach (start_weights[p]) start_weights[p] = 8'd0;
    env.set_weights(start_weights);

    // Hot lines of the mixed streams, read once
    if (mixed)
      for (int p = 0; p <= last; p++)
        for (int i = 0; i < ContentionHotLines; i++) begin
          eng_op op;
          env.read_line(p, contention_hot(p, i), 1, op);
        end

    // Streams, R holds and weights written under traffic
    for (int p = 0; p <= last; p++) begin
      line_addr_t base = ContentionStreamBase + line_addr_t'(p) * line_addr_t'(46'h10_0000);
      if (mixed) begin
        contention_mixed[p] = 1;
        contention_next[p]  = base;
      end else set_gen(env, p, 2, base, 0, 1);
    end
    contention_held = held;
    if (rewrite) begin
      contention_run(env, int'(warmup));
      env.set_weights(weights);
    end
    contention_run(env, int'(warmup));

    // Window
    env.read_counter(0, CountFull, full_before);
    for (int p = 0; p <= last; p++) start_count[p] = env.ports[p].lines_done;
    contention_run(env, int'(window));
    for (int p = 0; p <= last; p++) counts[p] = env.ports[p].lines_done - start_count[p];
    env.read_counter(0, CountFull, full_after);
    worst =
        contention_share(counts, 0, last, weights, $sformatf("credit_share_weights %s", variant));
    $display(
        "credit_share_weights %s: cap %0d, window %0d to %0d, worst deviation %0.2f%%, %0d tracker-full cycles",
        variant, cap, env.cycle - longint'(window), env.cycle, worst, full_after - full_before);
    if (full_after - full_before < longint'(window) / 4)
      env.model.error($sformatf(
                      "partition 0 was short of tracker credits in only %0d of %0d cycles",
                      full_after - full_before,
                      window
                      ));
    contention_quiet(env);
    env.measure("credit_share_weights", worst);
    env.finish(worst <= real'(FairnessBound), $sformatf(
               "%s: a port was %0.2f%% off its credit share", variant, worst));
  endtask

  // ===========================================================================
  // Snoops and idle hits around interlock and credit contention
  // ===========================================================================
  // Default build: ports 0 and 1 write parts of two lines of bank 0, ports 2
  // and 3 read resident lines of the same bank, and ports 4 to 7 stream misses
  // in a partition capped at 8 trackers at 4:2:1:1, ports 4 and 5 on the same
  // lines so that their reads merge. Reduced build: port 0 writes the lines and
  // port 1 streams misses under a cap of 8. The host CPU works on the written
  // and read lines, and the host snoops lines in the cycles after a GO-S.
  static task automatic contention_load(tb_env env, int cycles, output int armed);
    logic [7:0] weights[8] = '{8'd4, 8'd4, 8'd1, 8'd1, 8'd4, 8'd2, 8'd1, 8'd1};
    bit         reduced = env.cfg.num_ports < 8 || env.cfg.num_partitions < 4;
    line_addr_t pair = line_at(env, 0, ContentionPairSet, 132);
    line_addr_t flood = line_at(env, 0, ContentionFloodSet, 133);
    line_addr_t stream = ContentionStreamBase + line_addr_t'(46'h80_0000);
    int         stream_part = reduced ? 0 : part_of(env, 3);
    longint     next_arm;
    longint     end_cycle;

    env.cfg.d2h_init_credits = 64;
    env.cfg.lat_min          = ContentionHostMin;
    env.cfg.lat_max          = ContentionHostMax;
    env.cfg.valid_gap_max    = 0;
    env.cfg.ready_pct        = 100;
    env.cfg.max_reads        = ContentionReads;
    env.cfg.max_writes       = 8;
    env.cfg.cpu_max_ops      = 4;
    env.cfg.cpu_gap_max      = 20;
    start_up(env);
    if (!reduced) begin
      for (int p = 0; p < 8; p++) env.set_port_part(p, p < 2 ? 1 : (p < 4 ? 2 : stream_part));
      env.set_way_mask(1, 8'h0f);
      env.set_way_mask(2, 8'hf0);
    end
    env.set_trackers(stream_part, 0, 8);
    env.set_weights(weights);
    for (int i = 0; i < 2; i++) begin
      eng_op op;
      env.write_bytes(0, pair + line_addr_t'(i * NumBanks), tb_rand::line(), '1, 1, op);
    end
    if (!reduced)
      for (int i = 0; i < ContentionFloodLines; i++) begin
        eng_op op;
        env.read_line(2, flood + line_addr_t'(i * NumBanks), 1, op);
      end

    // Traffic
    if (reduced) begin
      set_gen(env, 0, 4, pair, 2, NumBanks);
      set_gen(env, 1, 2, stream, 0, 1);
    end else begin
      for (int p = 0; p < 2; p++) set_gen(env, p, 4, pair, 2, NumBanks);
      for (int p = 2; p < 4; p++) set_gen(env, p, 3, flood, ContentionFloodLines, NumBanks);
      for (int p = 4; p < 8; p++)
      set_gen(env, p, 2, stream + line_addr_t'(32'(p < 6 ? 0 : p)) * line_addr_t'(46'h1_0000), 0,
              1);
    end
    env.host.cpu_enable     = 1;
    env.host.cpu_base       = pair;
    env.host.cpu_stride     = NumBanks;
    env.host.cpu_lines      = reduced ? 2 : 2 + ContentionFloodLines;
    env.host.cpu_write_pct  = 40;
    env.host.cpu_mask_limit = 64'hffff_0000_ffff_0000;

    // Snoops in the cycles after a GO-S, armed again after each
    armed    = 0;
    next_arm = env.cycle;
    end_cycle    = env.cycle + longint'(cycles);
    while (env.cycle < end_cycle) begin
      if (env.cycle >= next_arm && !env.host.snoop_after_go) begin
        env.host.snoop_after_go_op     = tb_rand::chance(50) ? SnpData : SnpInv;
        env.host.snoop_after_go_states = 5'b00010;
        env.host.snoop_after_go_delay  = tb_rand::below(4);
        env.host.snoop_after_go_txn    = null;
        env.host.snoop_after_go        = 1;
        next_arm = env.cycle + longint'(tb_rand::range(20, 120));
        armed++;
      end
      env.wait_cycles(1);
    end
    env.host.snoop_after_go = 0;
    env.stop_traffic();
    env.wait_quiet(100000);
  endtask

  static task automatic t_contention_snoops(tb_env env);
    int  armed;
    real worst;
    int  answered;
    contention_load(env, ContentionWindow, armed);
    answered = env.model.snoop_latency.size();
    worst    = real'(env.model.max_snoop_latency());
    $display("CONTENTION: %0d snoops answered (%0d armed after a GO-S), worst %0.0f cycles",
             answered, armed, worst);
    if (answered < ContentionSnoopsMin)
      env.model.error($sformatf("only %0d snoops answered under contention", answered));
    env.measure("contention_snoops", worst);
    env.finish(worst <= real'(ContentionSnoopBound), $sformatf(
               "a snoop took %0.0f cycles under contention", worst));
  endtask

  // Idle read hit of every port after the load, settings and deficits kept
  static task automatic t_contention_hit_latency(tb_env env);
    int     armed;
    longint worst = 0;
    int     worst_port = -1;
    contention_load(env, ContentionWindow / 2, armed);
    env.wait_cycles(200);
    foreach (env.ports[p]) begin
      eng_op      op;
      line_addr_t line = line_at(env, p % 4, (40 + p) % int'(env.cfg.bank_sets), 134);
      env.read_line(p, line, 1, op);
      env.wait_cycles(30);
      env.read_line(p, line, 1, op);
      $display("[%0d] %s: port %0d idle hit %0d cycles", env.cycle, env.test_name, p,
               op.t_first - op.t_addr);
      if (op.t_first - op.t_addr > worst) begin
        worst      = op.t_first - op.t_addr;
        worst_port = p;
      end
      env.wait_cycles(30);
    end
    env.measure("contention_hit_latency", real'(worst));
    env.finish(worst <= longint'(ContentionHitBound), $sformatf(
               "idle read hit of port %0d took %0d cycles after contention", worst_port, worst));
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_varb_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "bound_interlock_ports":  t_bound_interlock_ports(env);
      "credit_share_weights":   t_credit_share_weights(env);
      "contention_snoops":      t_contention_snoops(env);
      "contention_hit_latency": t_contention_hit_latency(env);
      default:                  found = 0;
    endcase
  endtask
