// -----------------------------------------------------------------------------
// tests_vfree.svh : tracker free list held by idle banks
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int VfreeTagBase = 7000;
  localparam int VfreeHoldCycles = 800;
  localparam int VfreeQuietCycles = 100;
  localparam int VfreeSpreadHold = 300;
  localparam int VfreeSentLimit = 4000;

  // Bound terms, in cycles
  localparam int VfreeHeldPerBank = 2;
  localparam int VfreeRetryCycles = 6;
  localparam int VfreeReturnCycles = 2;
  localparam int VfreeCreditTail = 8;

  localparam int VfreeRaceRounds = 4;
  localparam int VfreeRaceHold = 300;
  localparam int VfreeRaceSpread = 24;
  localparam int VfreeRacePct = 35;

  localparam int VfreeStormCycles = 5000;
  localparam int VfreeStormOpen = 24;
  localparam int VfreeStormBurstMin = 4;
  localparam int VfreeStormBurstMax = 40;
  localparam int VfreeStormLatMin = 20;
  localparam int VfreeStormLatMax = 400;

  localparam int VfreeBursts = 12;
  localparam int VfreeBurstLatMin = 100;
  localparam int VfreeBurstLatMax = 400;
  localparam int VfreeOtherOpCycles = 3;

  localparam int VfreeStarveFrees = 16;
  localparam int VfreeStarveGap = 400;
  localparam int VfreeStarveLead = 600;
  localparam int VfreeStarveWaiting = 4;
  localparam int VfreeStarveBound = 100;

  // ===========================================================================
  // Run state
  // ===========================================================================
  static int vfree_used[NumBanks];
  static int vfree_worst;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Spread of the D2H requests of n reads of one bank, from the first request to
  // the last, with every tracker free. The bank allocates at most one tracker per
  // lookup, so n - 1 cycles. The other banks hold at most two indices each and
  // give back one per cycle once a credited request of the bank finds no offer,
  // so at most 2 * (NumBanks - 1) such events occur. Each costs the bank at most
  // the retry of its op (outcome at T3, R, P, I, T1, T2: 6 cycles) and the two
  // cycles of the return and the refill. The Architecture names no outcome for an
  // op without an offer, so it is taken as OutRetry, which is re-presented at
  // once. The last four credits of the partition
  // are granted one port per cycle, each judged a cycle ahead, for 8 more.
  static function automatic int vfree_bound(int reads);
    return reads - 1 + VfreeHeldPerBank * (int'(NumBanks) - 1) * (VfreeRetryCycles +
                                                                     VfreeReturnCycles) +
        VfreeCreditTail;
  endfunction

  // Next unused line of a bank
  static function automatic line_addr_t vfree_line(tb_env env, int bank);
    int sets = int'(env.cfg.bank_sets);
    int n = vfree_used[bank];
    vfree_used[bank] = n + 1;
    return line_at(env, bank, n % sets, VfreeTagBase + n / sets);
  endfunction

  // Reads of distinct new lines of one bank, dealt over the given ports
  static function automatic void vfree_push_reads(tb_env env, int bank, int count, bit alloc,
                                                  int ports[$], ref eng_op ops[$],
                                                  ref bit lines[line_addr_t]);
    for (int k = 0; k < count; k++) begin
      int         port = ports[k%ports.size()];
      line_addr_t line = vfree_line(env, bank);
      eng_op      op = env.ports[port].read_line(line, alloc, axi_id_t'(port * 16 + 8 + k % 4));
      env.ports[port].push(op);
      ops.push_back(op);
      lines[line] = 1;
    end
  endfunction

  static function automatic void vfree_all_ports(tb_env env, ref int ports[$]);
    ports.delete();
    foreach (env.ports[p]) ports.push_back(p);
  endfunction

  // First requests on the given lines from history entry first on. A read sent
  // back as new after its answer requests its line again, and only the first
  // request shows when a tracker was found.
  static function automatic void vfree_sent(tb_env env, int first, bit lines[line_addr_t],
                                            output int count, output longint t_first,
                                            output longint t_last, output longint go_first);
    bit seen[line_addr_t];
    count    = 0;
    t_first  = Never;
    t_last   = -1;
    go_first = Never;
    for (int k = first; k < env.model.req_history.size(); k++) begin
      pin_req r = env.model.req_history[k];
      if (r.time_go >= 0 && r.time_go < go_first && lines.exists(r.req.addr)) go_first = r.time_go;
      if (!lines.exists(
              r.req.addr
          ) || r.req.opcode inside {D2hCleanEvict, D2hDirtyEvict} || seen.exists(
              r.req.addr
          ))
        continue;
      seen[r.req.addr] = 1;
      count++;
      if (r.time_sent < t_first) t_first = r.time_sent;
      if (r.time_sent > t_last) t_last = r.time_sent;
    end
  endfunction

  static function automatic int vfree_sent_before(tb_env env, int first, bit lines[line_addr_t],
                                                  longint limit_time);
    bit seen[line_addr_t];
    for (int k = first; k < env.model.req_history.size(); k++) begin
      pin_req r = env.model.req_history[k];
      if (lines.exists(r.req.addr) && r.time_sent < limit_time) seen[r.req.addr] = 1;
    end
    return seen.num();
  endfunction

  static task automatic vfree_wait_sent(tb_env env, int first, bit lines[line_addr_t], int expected,
                                        string why);
    int     count;
    longint t_first;
    longint t_last;
    longint go_first;
    longint start = env.cycle;
    forever begin
      vfree_sent(env, first, lines, count, t_first, t_last, go_first);
      if (count >= expected) break;
      if (env.cycle - start > longint'(VfreeSentLimit)) begin
        env.model.error(
            $sformatf(
            "%s: %0d of %0d requests sent in %0d cycles", why, count, expected, VfreeSentLimit));
        break;
      end
      env.wait_cycles(1);
    end
  endtask

  // Judge the request spread of one batch of reads against the bound
  static function automatic void vfree_judge(tb_env env, int first, bit lines[line_addr_t],
                                             int reads, int bank, int slack, string why);
    int     count;
    longint t_first;
    longint t_last;
    longint go_first;
    int     bound = vfree_bound(reads) + slack;
    vfree_sent(env, first, lines, count, t_first, t_last, go_first);
    if (count != reads) begin
      env.model.error($sformatf(
                      "%s: %0d requests for %0d reads of bank %0d", why, count, reads, bank));
      return;
    end
    if (t_last - t_first > longint'(bound))
      env.model.error($sformatf(
                      "%s: reads of bank %0d sent requests from cycle %0d to %0d, %0d cycles against a bound of %0d; %0d of %0d sent within the bound",
                      why,
                      bank,
                      t_first,
                      t_last,
                      t_last - t_first,
                      bound,
                      vfree_sent_before(
                          env, first, lines, t_first + longint'(bound) + 1
                      ),
                      reads
                      ));
    if (int'(t_last - t_first) - (reads - 1) > vfree_worst)
      vfree_worst = int'(t_last - t_first) - (reads - 1);
  endfunction

  // ===========================================================================
  // Quiet-block check
  // ===========================================================================
  // With the block quiet, one read per tracker to a single bank, answered after
  // VfreeHoldCycles, must find every tracker within the bound and before the
  // first GO. The reads do not allocate, so no victim or eviction is involved.
  static task automatic vfree_check_bank(tb_env env, int bank, string why);
    int          trackers = int'(env.cfg.num_trackers);
    int          first;
    int          count;
    longint      t_first;
    longint      t_last;
    longint      go_first;
    longint      full_before;
    longint      full_after;
    int          ports[$];
    eng_op       ops[$];
    bit          lines[line_addr_t];
    bit          saved_fixed = env.cfg.fixed_latency;
    int unsigned saved_lat = env.cfg.fixed_lat;
    int unsigned saved_gap = env.cfg.valid_gap_max;
    string       what = $sformatf("%s, quiet check of bank %0d", why, bank);

    env.wait_quiet();
    env.wait_cycles(VfreeQuietCycles);
    env.read_counter(0, CountFull, full_before);
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = VfreeHoldCycles;
    env.cfg.valid_gap_max = 0;
    vfree_all_ports(env, ports);
    first = env.model.req_history.size();
    vfree_push_reads(env, bank, trackers, 0, ports, ops, lines);
    foreach (ops[i]) env.wait_op(ops[i]);
    env.cfg.fixed_latency = saved_fixed;
    env.cfg.fixed_lat     = saved_lat;
    env.cfg.valid_gap_max = saved_gap;
    env.read_counter(0, CountFull, full_after);

    vfree_sent(env, first, lines, count, t_first, t_last, go_first);
    if (count == trackers && t_last >= go_first)
      env.model.error($sformatf(
                      "%s: %0d of %0d trackers free, last request at cycle %0d after the first GO at %0d",
                      what,
                      vfree_sent_before(
                          env, first, lines, go_first
                      ),
                      trackers,
                      t_last,
                      go_first
                      ));
    vfree_judge(env, first, lines, trackers, bank, 0, what);
    if (full_after != full_before)
      env.model.error(
          $sformatf(
          "%s: %0d tracker-full cycles with every tracker free", what, full_after - full_before));
    env.measure($sformatf("%s_bank%0d_spread", env.test_name, bank), real'(t_last - t_first));
  endtask

  // Every bank in turn, from a seeded start
  static task automatic vfree_check_all(tb_env env, string why);
    int start = int'(tb_rand::below(NumBanks));
    for (int b = 0; b < int'(NumBanks); b++)
      vfree_check_bank(env, (start + b) % int'(NumBanks), why);
  endtask

  // ===========================================================================
  // Every tracker in use over the four banks, then one bank alone
  // ===========================================================================
  static task automatic t_free_spread_quiet(tb_env env);
    int trackers = int'(env.cfg.num_trackers);
    int start;
    int ports[$];
    start_up(env);
    start = int'(tb_rand::below(NumBanks));
    vfree_all_ports(env, ports);
    for (int round = 0; round < int'(NumBanks); round++) begin
      eng_op       ops[$];
      bit          lines[line_addr_t];
      int          first = env.model.req_history.size();
      int          count;
      longint      t_first;
      longint      t_last;
      longint      go_first;
      bit          saved_fixed = env.cfg.fixed_latency;
      int unsigned saved_lat = env.cfg.fixed_lat;

      // one tracker per read, dealt over the banks
      env.cfg.fixed_latency = 1;
      env.cfg.fixed_lat     = VfreeSpreadHold;
      for (int k = 0; k < trackers; k++) begin
        int         port = ports[k%ports.size()];
        line_addr_t line = vfree_line(env, (k + round) % int'(NumBanks));
        eng_op      op = env.ports[port].read_line(line, 1, axi_id_t'(port * 16 + 4 + k % 4));
        env.ports[port].push(op);
        ops.push_back(op);
        lines[line] = 1;
      end
      foreach (ops[i]) env.wait_op(ops[i]);
      env.cfg.fixed_latency = saved_fixed;
      env.cfg.fixed_lat     = saved_lat;
      vfree_sent(env, first, lines, count, t_first, t_last, go_first);
      if (count != trackers || t_last >= go_first)
        env.model.error($sformatf(
                        "round %0d: %0d of %0d spread reads sent a request before the first GO",
                        round,
                        vfree_sent_before(
                            env, first, lines, go_first
                        ),
                        trackers
                        ));

      vfree_check_bank(env, (start + round) % int'(NumBanks), $sformatf("round %0d", round));
    end
    env.measure({env.test_name, "_excess"}, real'(vfree_worst));
    env.finish();
  endtask

  // ===========================================================================
  // Requests of other banks as one bank's trackers free up
  // ===========================================================================
  // Every tracker is taken by one bank and answered at a fixed latency, so the
  // trackers free up one per cycle. Reads of the other banks are issued at random
  // through that window, with a seeded offset, so their credited requests find no
  // offer in the cycles the frees land.
  static task automatic t_free_refill_race(tb_env env);
    int trackers = int'(env.cfg.num_trackers);
    int ports[$];
    start_up(env);
    vfree_all_ports(env, ports);
    for (int round = 0; round < VfreeRaceRounds; round++) begin
      int          bank = int'(tb_rand::below(NumBanks));
      int          first = env.model.req_history.size();
      int          offset = int'(tb_rand::range(0, 2 * VfreeRaceSpread)) - VfreeRaceSpread;
      int          late = 0;
      longint      t_first;
      longint      t_last;
      longint      go_first;
      longint      window;
      int          count;
      eng_op       ops[$];
      bit          lines[line_addr_t];
      bit          saved_fixed = env.cfg.fixed_latency;
      int unsigned saved_lat = env.cfg.fixed_lat;
      int unsigned saved_gap = env.cfg.valid_gap_max;

      // every tracker to one bank
      env.cfg.fixed_latency = 1;
      env.cfg.fixed_lat     = VfreeRaceHold;
      env.cfg.valid_gap_max = 0;
      vfree_push_reads(env, bank, trackers, bit'(round % 2), ports, ops, lines);
      vfree_wait_sent(env, first, lines, trackers, $sformatf("round %0d", round));
      vfree_sent(env, first, lines, count, t_first, t_last, go_first);

      // other banks through the frees
      window = t_first + longint'(VfreeRaceHold) + longint'(offset);
      while (env.cycle < window) env.wait_cycles(1);
      while (env.cycle < window + longint'(trackers) + longint'(2 * VfreeRaceSpread)) begin
        foreach (ports[i]) begin
          if (tb_rand::chance(VfreeRacePct) && env.ports[ports[i]].reads_open() < 24) begin
            int         other = (bank + 1 + int'(tb_rand::below(NumBanks - 1))) % int'(NumBanks);
            line_addr_t line = vfree_line(env, other);
            eng_op op = env.ports[ports[i]].read_line(line, tb_rand::chance(50),
                                                      axi_id_t'(ports[i] * 16 + 12 + late % 4));
            env.ports[ports[i]].push(op);
            ops.push_back(op);
            late++;
          end
        end
        env.wait_cycles(1);
      end
      foreach (ops[i]) env.wait_op(ops[i]);
      env.cfg.fixed_latency = saved_fixed;
      env.cfg.fixed_lat     = saved_lat;
      env.cfg.valid_gap_max = saved_gap;
      $display("[%0d] %s: round %0d, bank %0d, offset %0d, %0d reads of other banks", env.cycle,
               env.test_name, round, bank, offset, late);

      vfree_check_all(env, $sformatf("round %0d", round));
    end
    env.measure({env.test_name, "_excess"}, real'(vfree_worst));
    env.finish();
  endtask

  // ===========================================================================
  // Bursts of every port to changing banks
  // ===========================================================================
  static task automatic t_free_storm(tb_env env);
    int     bank[MaxPorts];
    int     left[MaxPorts];
    int     next_id[MaxPorts];
    int     reads = 0;
    longint stop;
    eng_op  ops[$];
    start_up(env);
    env.cfg.lat_min = VfreeStormLatMin;
    env.cfg.lat_max = VfreeStormLatMax;
    stop            = env.cycle + longint'(VfreeStormCycles);
    while (env.cycle < stop) begin
      foreach (env.ports[p]) begin
        line_addr_t line;
        eng_op      op;
        if (env.ports[p].reads_open() >= VfreeStormOpen || !tb_rand::chance(60)) continue;
        if (left[p] == 0) begin
          bank[p] = int'(tb_rand::below(NumBanks));
          left[p] = int'(tb_rand::range(VfreeStormBurstMin, VfreeStormBurstMax));
        end
        left[p]--;
        line = vfree_line(env, bank[p]);
        op   = env.ports[p].read_line(line, tb_rand::chance(50), axi_id_t'(p * 16 + next_id[p]));
        next_id[p] = (next_id[p] + 1) % 4;
        env.ports[p].push(op);
        ops.push_back(op);
        reads++;
      end
      env.wait_cycles(1);
    end
    foreach (ops[i]) env.wait_op(ops[i]);
    $display("[%0d] %s: %0d reads", env.cycle, env.test_name, reads);
    vfree_check_all(env, "after the bursts");
    env.measure({env.test_name, "_excess"}, real'(vfree_worst));
    env.finish();
  endtask

  // ===========================================================================
  // Alternating bursts of two partitions, each held to half the trackers
  // ===========================================================================
  static task automatic t_free_part_bursts(tb_env env);
    int    trackers = int'(env.cfg.num_trackers);
    int    share = trackers / 2;
    int    ports[2][$];
    eng_op live[2][$];
    if (env.cfg.num_partitions < 2 || env.cfg.num_ports < 2) begin
      env.model.error("free_part_bursts needs two partitions and two ports");
      env.finish();
    end
    start_up(env);
    foreach (env.ports[p]) begin
      env.set_port_part(p, p % 2);
      ports[p%2].push_back(p);
    end
    env.set_trackers(0, share, 0);
    env.set_trackers(1, share, 0);
    env.cfg.lat_min = VfreeBurstLatMin;
    env.cfg.lat_max = VfreeBurstLatMax;

    // Partition 0 takes the even banks and partition 1 the odd ones. A live read
    // of the other partition can still present one lookup in its own bank (a
    // woken read or a read sent back as new), and that bank returns nothing while
    // the op is at T1 to T3, so each such read widens the bound by 3 cycles.
    for (int burst = 0; burst < VfreeBursts; burst++) begin
      int    part = burst % 2;
      int    bank = 2 * int'(tb_rand::below(NumBanks / 2)) + part;
      int    first;
      int    other = 0;
      int    count;
      longint pushed;
      longint t_first;
      longint t_last;
      longint go_first;
      bit    lines[line_addr_t];
      eng_op ops[$];

      // the partition's credits are back once its previous burst is done
      foreach (live[part][i]) env.wait_op(live[part][i]);
      live[part].delete();
      env.wait_cycles(2);
      foreach (live[1-part][i]) if (!live[1-part][i].done) other++;
      first  = env.model.req_history.size();
      pushed = env.cycle;
      vfree_push_reads(env, bank, share, tb_rand::chance(50), ports[part], ops, lines);
      foreach (ops[i]) live[part].push_back(ops[i]);
      vfree_wait_sent(env, first, lines, share, $sformatf("burst %0d", burst));
      vfree_judge(env, first, lines, share, bank, VfreeOtherOpCycles * other, $sformatf(
                  "burst %0d of partition %0d", burst, part));

      // wait of the bank, from the push to the last request
      vfree_sent(env, first, lines, count, t_first, t_last, go_first);
      $display(
          "[%0d] %s: burst %0d, partition %0d, bank %0d: requests %0d to %0d after the push, %0d reads of the other partition live",
          env.cycle, env.test_name, burst, part, bank, t_first - pushed, t_last - pushed, other);
      env.measure($sformatf("%s_burst%0d_bank%0d_wait", env.test_name, burst, bank),
                  real'(t_last - pushed));
    end
    foreach (live[part]) foreach (live[part][i]) env.wait_op(live[part][i]);
    env.wait_quiet();

    // whole pool to partition 0 for the quiet check
    foreach (env.ports[p]) env.set_port_part(p, 0);
    env.set_trackers(0, 0, trackers);
    env.set_trackers(1, 0, trackers);
    vfree_check_all(env, "after the bursts");
    env.measure({env.test_name, "_excess"}, real'(vfree_worst));
    env.finish();
  endtask

  // ===========================================================================
  // Trackers freed one at a time to reads waiting in every bank
  // ===========================================================================
  // Every tracker is taken and held, and each port has more reads of all four
  // banks waiting. The host then answers one held read every VfreeStarveGap
  // cycles and holds every later request to the end, so each free is the only
  // free index of the block. Credited requests of several banks meet that one
  // index and banks starve in turn. Each free must be taken by a waiting read
  // within VfreeStarveBound cycles of its GO, the limit of a request waiting
  // for its partition's only tracker credit. A starved bank may keep the index
  // for 32 cycles before it goes to a refused bank, and the bound covers that.
  static bit vfree_starve_live;

  static task automatic vfree_starve_schedule(tb_env env, int first, longint base, longint last);
    vfree_starve_live = 1;
    fork
      while (vfree_starve_live) begin
        int     sent = env.model.req_history.size() - first;
        longint due = (sent < VfreeStarveFrees) ? base + longint'(sent * VfreeStarveGap) : last;
        env.host.hold_shared_cycles = (due > env.cycle) ? int'(due - env.cycle) : 0;
        env.wait_cycles(1);
      end
    join_none
  endtask

  static task automatic t_free_starved_keep(tb_env env);
    int     trackers = int'(env.cfg.num_trackers);
    int     ports[$];
    int     first;
    int     shift = int'(tb_rand::below(NumBanks));
    longint base;
    longint last;
    longint full_before;
    longint full_after;
    longint worst = 0;
    int     late = 0;
    eng_op  ops[$];
    bit     lines[line_addr_t];
    start_up(env);
    env.cfg.max_reads     = 32;
    env.cfg.ready_pct     = 100;
    env.cfg.valid_gap_max = 0;
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = 0;
    env.read_counter(0, CountFull, full_before);
    vfree_all_ports(env, ports);

    // held reads and the reads behind them, each port over every bank
    first = env.model.req_history.size();
    base  = env.cycle + longint'(VfreeStarveLead);
    last  = base + longint'(VfreeStarveFrees * VfreeStarveGap);
    vfree_starve_schedule(env, first, base, last);
    for (int k = 0; k < trackers / ports.size() + VfreeStarveWaiting; k++)
      foreach (ports[i]) begin
        int         port = ports[i];
        line_addr_t line = vfree_line(env, (k + port + shift) % int'(NumBanks));
        eng_op      op = env.ports[port].read_line(line, 1, axi_id_t'(port * 16 + k % 4));
        env.ports[port].push(op);
        ops.push_back(op);
        lines[line] = 1;
      end
    while (env.cycle < base) env.wait_cycles(1);
    if (env.model.req_history.size() - first != trackers)
      env.model.error($sformatf(
                      "%0d requests before the first free, expected one per tracker (%0d)",
                      env.model.req_history.size() - first,
                      trackers
                      ));

    // each free taken by a waiting read, timed up to the next free
    for (int k = 0; k < VfreeStarveFrees; k++) begin
      longint freed = base + longint'(k * VfreeStarveGap);
      longint next = freed + longint'(VfreeStarveGap);
      int     sent = env.model.req_history.size();
      longint wait_taken;
      while (env.cycle < next && env.model.req_history.size() == sent) env.wait_cycles(1);
      wait_taken = (env.model.req_history.size() == sent) ? Never :
          env.model.req_history[sent].time_sent - freed;
      if (wait_taken > longint'(VfreeStarveBound)) begin
        late++;
        env.model.error($sformatf(
                        "free %0d at cycle %0d: %s, against a bound of %0d cycles",
                        k,
                        freed,
                        (wait_taken == Never) ? "not taken before the next free" : $sformatf(
                            "taken after %0d cycles", wait_taken
                        ),
                        VfreeStarveBound
                        ));
      end
      if (wait_taken != Never && wait_taken > worst) worst = wait_taken;
      while (env.cycle < next) env.wait_cycles(1);
    end
    vfree_starve_live = 0;
    env.host.hold_shared_cycles = 0;
    env.cfg.fixed_latency = 0;

    foreach (ops[i]) env.wait_op(ops[i]);
    env.read_counter(0, CountFull, full_after);
    if (full_after == full_before) env.model.error("no tracker-full cycle while the reads waited");
    $display(
        "[%0d] %s: %0d reads, %0d frees, %0d not taken within %0d cycles, worst %0d cycles from a free to a request",
        env.cycle, env.test_name, ops.size(), VfreeStarveFrees, late, VfreeStarveBound, worst);
    env.measure({env.test_name, "_reuse"}, real'(worst));
    env.measure({env.test_name, "_late"}, real'(late));
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_vfree_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "free_spread_quiet": t_free_spread_quiet(env);
      "free_refill_race":  t_free_refill_race(env);
      "free_storm":        t_free_storm(env);
      "free_part_bursts":  t_free_part_bursts(env);
      "free_starved_keep": t_free_starved_keep(env);
      default:             found = 0;
    endcase
  endtask
