// -----------------------------------------------------------------------------
// tests_rules.svh : reserves, protocol errors, registers and review cases
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int RulesTrackerReserve = 4;
  localparam int RulesPullReserve = 4;
  localparam int RulesHostHold = 1500;
  localparam int RulesSnoopBound = 40;
  localparam int RulesShareWindow = 30000;
  localparam int RulesRateWindow = 20000;

  // A window's lookup rate may differ by the operations in flight at its
  // edges, about 50 in 20,000 cycles
  localparam real RulesRateSlack = 0.02;

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  // Live tracker requests for a set of lines. A write counts until its pull
  // reaches the block, because the block frees the pull slot before the pull
  // data leaves and may send the next write in the same cycle.
  static function automatic int tracker_reqs_of(tb_env env, bit lines[line_addr_t],
                                                bit writes_only);
    int count = 0;
    foreach (env.model.reqs[c]) begin
      pin_req r = env.model.reqs[c];
      if (r.req.cqid[CqidWidth-1] != CqidTracker) continue;
      if (!lines.exists(r.req.addr)) continue;
      if (writes_only && !(r.req.opcode inside {D2hItoMWr, D2hWrCur, D2hWrInv})) continue;
      if (writes_only && r.pull_seen) continue;
      count++;
    end
    return count;
  endfunction

  // Sent time of the request for a line, or -1 while none was sent
  static function automatic longint sent_at(tb_env env, line_addr_t line, longint from);
    foreach (env.model.req_history[i])
    if (env.model.req_history[i].req.addr == line && env.model.req_history[i].time_sent >= from)
      return env.model.req_history[i].time_sent;
    return -1;
  endfunction

  // Earliest completion of the requests sent since a cycle, or Never
  static function automatic longint first_done(tb_env env, longint from);
    longint earliest = Never;
    foreach (env.model.req_history[i])
    if (env.model.req_history[i].time_sent >= from && env.model.req_history[i].time_done >= 0 &&
          env.model.req_history[i].time_done < earliest)
      earliest = env.model.req_history[i].time_done;
    return earliest;
  endfunction

  // Earliest GO or GO_WritePull of the requests sent since a cycle, or Never
  static function automatic longint first_go(tb_env env, longint from);
    longint earliest = Never;
    foreach (env.model.req_history[i])
    if (env.model.req_history[i].time_sent >= from && env.model.req_history[i].time_go >= 0 &&
          env.model.req_history[i].time_go < earliest)
      earliest = env.model.req_history[i].time_go;
    return earliest;
  endfunction

  static task automatic wait_sent(tb_env env, line_addr_t lines[$], longint from, int limit,
                                  output bit all_sent);
    longint start = env.cycle;
    all_sent = 0;
    while (env.cycle - start <= longint'(limit)) begin
      int missing = 0;
      foreach (lines[i]) if (sent_at(env, lines[i], from) < 0) missing++;
      if (missing == 0) begin
        all_sent = 1;
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Reset between cases whose first error must reach PROTO_ERR_LOG
  static task automatic fresh_epoch(tb_env env);
    env.wait_quiet();
    env.wait_cycles(20);
    env.reset_dut(4);
    env.wait_cycles(40);
    env.csr_write(CoverRegIrqEnable, 32'h1 << CoverIrqProto);
  endtask

  static task automatic expect_proto(tb_env env, proto_err_e code, cqid_t cqid, string what);
    logic [31:0] value;
    env.wait_cycles(20);
    expect_reg(env, CoverRegProtoCount, 32'd1, {what, ": PROTO_ERR_COUNT"});
    expect_reg(env, CoverRegProtoLog, {1'b1, 3'd0, cqid, 13'd0, code}, {what, ": PROTO_ERR_LOG"});
    env.csr_read(CoverRegIrqStatus, value);
    if (!value[CoverIrqProto])
      env.model.error($sformatf("%s: IRQ_STATUS protocol bit not set", what));
    if (env.apb.vif.irq !== 1'b1)
      env.model.error($sformatf("%s: irq low with the protocol bit enabled", what));
  endtask

  // Completed lines of a group of ports over a window
  static task automatic lines_window(tb_env env, int first, int last, int cycles,
                                     output longint counts[8]);
    longint start_count[8];
    for (int p = first; p <= last; p++) start_count[p] = env.ports[p].lines_done;
    env.wait_cycles(cycles);
    for (int p = 0; p < 8; p++) counts[p] = 0;
    for (int p = first; p <= last; p++) counts[p] = env.ports[p].lines_done - start_count[p];
  endtask

  // ===========================================================================
  // Tracker reserve beside a flooding partition
  // ===========================================================================
  // Partition A on ports 0 to 5 holds every pool tracker while the host holds
  // its reads. B reserves four trackers, gets them at once, and its fifth and
  // sixth reads wait for the pool.
  static task automatic t_tracker_reserve(tb_env env);
    int          part_a = part_of(env, 1);
    int          part_b = part_of(env, 2);
    int          pool = int'(env.cfg.num_trackers) - RulesTrackerReserve;
    int          peak_a = 0;
    bit          watching = 1;
    bit          lines_a[line_addr_t];
    line_addr_t  first_b[$];
    line_addr_t  later_b[$];
    eng_op       ops[$];
    longint      b_start;
    longint      later_start;
    longint      full_a;
    longint      full_b;
    bit          all_sent;
    if (env.cfg.num_partitions < 3 || env.cfg.num_ports < 8) begin
      env.model.error("tracker_reserve needs three partitions and eight ports");
      env.finish();
    end
    env.cfg.valid_gap_max = 0;
    start_up(env);
    for (int p = 0; p < 6; p++) env.set_port_part(p, part_a);
    env.set_port_part(6, part_b);
    env.set_port_part(7, part_b);
    env.set_trackers(part_b, RulesTrackerReserve, int'(env.cfg.num_trackers));
    env.host.hold_shared_cycles = RulesHostHold;

    fork
      while (watching) begin
        int live_a = tracker_reqs_of(env, lines_a, 0);
        if (live_a > peak_a) peak_a = live_a;
        env.wait_cycles(1);
      end
      begin
        // A: 32 reads of distinct lines on each of its six ports
        for (int i = 0; i < 192; i++) begin
          line_addr_t line = line_at(env, i % 4, (i / 4) % 64, 2100 + i / 256);
          int         port = i % 6;
          eng_op      op = env.ports[port].read_line(line, 1, axi_id_t'(port * 16 + i % 4));
          lines_a[line] = 1;
          env.ports[port].push(op);
          ops.push_back(op);
        end
        env.wait_cycles(400);

        // B: its reserve while A holds the pool
        b_start = env.cycle;
        for (int i = 0; i < RulesTrackerReserve; i++) begin
          line_addr_t line = line_at(env, i % 4, i, 2200);
          eng_op      op = env.ports[6 + i % 2].read_line(line, 1, axi_id_t'('h60 + i));
          env.ports[6+i%2].push(op);
          ops.push_back(op);
          first_b.push_back(line);
        end
        wait_sent(env, first_b, b_start, 300, all_sent);
        if (!all_sent)
          env.model.error($sformatf(
                          "partition B's %0d reserved reads were not all sent within 300 cycles",
                          RulesTrackerReserve
                          ));
        if (first_done(env, 0) < env.cycle)
          env.model.error(
              "a tracker of partition A was released before B's reads went out, so A never held the pool");
        env.read_counter(part_b, CountFull, full_b);
        if (full_b != 0)
          env.model.error(
              $sformatf("partition B counted %0d tracker-full cycles within its reserve", full_b));

        // B beyond its reserve waits for the pool
        later_start = env.cycle;
        for (int i = 0; i < 2; i++) begin
          line_addr_t line = line_at(env, i % 4, 8 + i, 2200);
          eng_op      op = env.ports[6 + i % 2].read_line(line, 1, axi_id_t'('h68 + i));
          env.ports[6+i%2].push(op);
          ops.push_back(op);
          later_b.push_back(line);
        end
        foreach (ops[i]) env.wait_op(ops[i], 40000);
        watching = 0;
      end
    join
    env.host.hold_shared_cycles = 0;

    $display("[%0d] %s: A held at most %0d trackers, pool %0d", env.cycle, env.test_name, peak_a,
             pool);
    if (peak_a > pool)
      env.model.error(
          $sformatf(
          "partition A held %0d trackers, more than the %0d left by B's reserve", peak_a, pool));
    if (peak_a < pool)
      env.model.error($sformatf(
                      "partition A held at most %0d trackers with 192 reads waiting, expected the pool of %0d",
                      peak_a,
                      pool
                      ));
    if (peak_a == pool)
      foreach (later_b[i]) begin
        longint sent = sent_at(env, later_b[i], later_start);
        longint freed = first_done(env, 0);
        if (sent >= 0 && sent < freed)
          env.model.error($sformatf(
                          "partition B's read of line 0x%0h beyond its reserve sent at %0d, before the first release at %0d",
                          later_b[i],
                          sent,
                          freed
                          ));
      end
    env.read_counter(part_a, CountFull, full_a);
    if (full_a == 0)
      env.model.error("partition A counted no tracker-full cycle with its reads waiting");
    env.set_trackers(part_b, 0, int'(env.cfg.num_trackers));
    env.finish();
  endtask

  // ===========================================================================
  // Write-pull slot reserve beside a flooding partition
  // ===========================================================================
  // Partition A on ports 0 to 3 sends non-allocating full-line writes, each
  // holding a pull slot until the host pulls 600 cycles later. B reserves four
  // slots, gets them at once, and its fifth and sixth writes wait.
  static task automatic t_pull_reserve(tb_env env);
    int          part_a = part_of(env, 1);
    int          part_b = part_of(env, 2);
    int          shared_slots = int'(NumPullSlots) - RulesPullReserve;
    int          peak_a = 0;
    bit          watching = 1;
    bit          lines_a[line_addr_t];
    line_addr_t  first_b[$];
    line_addr_t  later_b[$];
    eng_op       ops[$];
    longint      b_start;
    longint      later_start;
    bit          all_sent;
    if (env.cfg.num_partitions < 3 || env.cfg.num_ports < 6) begin
      env.model.error("pull_reserve needs three partitions and six ports");
      env.finish();
    end
    env.cfg.valid_gap_max  = 0;
    env.cfg.lat_min        = 600;
    env.cfg.lat_max        = 600;
    env.cfg.split_pull_pct = 0;
    start_up(env);
    for (int p = 0; p < 4; p++) env.set_port_part(p, part_a);
    env.set_port_part(4, part_b);
    env.set_port_part(5, part_b);
    env.set_evict(part_b, 0, RulesPullReserve);

    fork
      while (watching) begin
        int live_a = tracker_reqs_of(env, lines_a, 1);
        if (live_a > peak_a) peak_a = live_a;
        env.wait_cycles(1);
      end
      begin
        for (int i = 0; i < 128; i++) begin
          line_addr_t line = line_at(env, i % 4, (i / 4) % 64, 2500 + i / 256);
          int         port = i % 4;
          eng_op      op = env.ports[port].write_bytes(line, tb_rand::line(), '1, 0, axi_id_t'(port * 16 + i % 4));
          lines_a[line] = 1;
          env.ports[port].push(op);
          ops.push_back(op);
        end
        env.wait_cycles(400);

        b_start = env.cycle;
        for (int i = 0; i < RulesPullReserve; i++) begin
          line_addr_t line = line_at(env, i % 4, i, 2600);
          eng_op      op = env.ports[4 + i % 2].write_bytes(line, tb_rand::line(), '1, 0, axi_id_t'('h60 + i));
          env.ports[4+i%2].push(op);
          ops.push_back(op);
          first_b.push_back(line);
        end
        wait_sent(env, first_b, b_start, 150, all_sent);
        if (!all_sent)
          env.model.error($sformatf(
                          "partition B's %0d writes within its pull reserve were not all sent within 150 cycles",
                          RulesPullReserve
                          ));

        later_start = env.cycle;
        for (int i = 0; i < 2; i++) begin
          line_addr_t line = line_at(env, i % 4, 8 + i, 2600);
          eng_op      op = env.ports[4 + i % 2].write_bytes(line, tb_rand::line(), '1, 0, axi_id_t'('h68 + i));
          env.ports[4+i%2].push(op);
          ops.push_back(op);
          later_b.push_back(line);
        end
        foreach (ops[i]) env.wait_op(ops[i], 40000);
        foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "non-allocating write");
        watching = 0;
      end
    join

    $display("[%0d] %s: A held at most %0d pull slots, %0d unreserved", env.cycle, env.test_name,
             peak_a, shared_slots);
    if (peak_a > shared_slots)
      env.model.error($sformatf(
                      "partition A held %0d write-pull slots, more than the %0d left by B's reserve",
                      peak_a,
                      shared_slots
                      ));
    if (peak_a < shared_slots)
      env.model.error($sformatf(
                      "partition A held at most %0d write-pull slots with 128 writes waiting, expected %0d",
                      peak_a,
                      shared_slots
                      ));
    if (peak_a == shared_slots)
      foreach (later_b[i]) begin
        longint sent = sent_at(env, later_b[i], later_start);
        longint freed = first_go(env, 0);
        if (sent >= 0 && sent < freed)
          env.model.error($sformatf(
                          "partition B's write of line 0x%0h beyond its reserve sent at %0d, before the first pull at %0d",
                          later_b[i],
                          sent,
                          freed
                          ));
      end
    env.set_evict(part_b, 0, 0);
    env.finish();
  endtask

  // ===========================================================================
  // Last write-pull slot of a partition taken beside waiting writes
  // ===========================================================================
  // Partition A on ports 0 to 4 is held a few slots short of its limit by
  // writes that the host pulls late. Groups of four writes from ports 0 to 3
  // then reach one bank together, so the last slot is taken while other writes
  // of the partition wait, both when a group arrives and when its parked
  // writes are woken. A slot is counted until its pull reaches the block, which
  // never exceeds the slots held.
  //
  // In the crowded phase partition B on ports 5 to 7 keeps partial write hits
  // going in the other three banks. Those banks hold pull candidates that
  // their ops do not take, so the few free slots of the pool can leave bank 0
  // a single candidate while A still has room for a second write behind the
  // first.
  localparam int PullFillerHold = 8000;
  localparam int PullCrowdHold = 12000;
  localparam int PullTurnHold = 150;
  localparam int PullRounds = 8;
  localparam int PullCrowdRounds = 24;
  localparam int PullWriters = 4;

  static task automatic pull_second_phase(tb_env env, int part_a, int part_b, int reserve_a,
                                          int reserve_b, int room, bit crowd, int phase);
    int          limit = int'(NumPullSlots) - reserve_b;
    int          rounds = crowd ? PullCrowdRounds : PullRounds;
    int          hold = crowd ? PullCrowdHold : PullFillerHold;
    int          pushed = 0;
    int          peak = 0;
    int          squeezes = 0;
    bit          watching = 1;
    bit          lines_a[line_addr_t];
    bit          sent[line_addr_t];
    line_t       data_of[line_addr_t];
    line_addr_t  fillers[$];
    eng_op       ops[$];
    longint      start;
    bit          all_sent;

    // reserves, lowered before either is raised
    env.wait_quiet();
    env.set_evict(part_a, 0, 0);
    env.set_evict(part_b, 0, reserve_b);
    env.set_evict(part_a, 0, reserve_a);
    start = env.cycle;

    // all but the room held for the whole phase
    env.cfg.lat_min = hold;
    env.cfg.lat_max = hold;
    for (int f = 0; f < limit - room; f++) begin
      line_addr_t line = line_at(env, f % int'(NumBanks), f, 2800 + phase);
      line_t      data = tb_rand::line();
      eng_op      op = env.ports[4].write_bytes(line, data, '1, 0, axi_id_t'('h40 + f));
      lines_a[line] = 1;
      data_of[line] = data;
      env.ports[4].push(op);
      ops.push_back(op);
      fillers.push_back(line);
      pushed++;
    end
    wait_sent(env, fillers, start, 500, all_sent);
    if (!all_sent)
      env.model.error($sformatf(
                      "phase %0d: the %0d writes that hold partition A's slots were not sent",
                      phase,
                      limit - room
                      ));

    // The host fixes a request's latency when the request arrives, up to
    // arrive_max cycles after it is sent.
    env.wait_cycles(int'(env.cfg.arrive_max) + 2);
    env.cfg.lat_min = PullTurnHold;
    env.cfg.lat_max = PullTurnHold;
    if (crowd)
      for (int i = 0; i < 3; i++)
        set_gen(env, 5 + i, 4, line_at(env, 1 + i, 0, 3000 + i), 8, NumBanks);

    fork
      while (watching) begin
        int live = tracker_reqs_of(env, lines_a, 1);
        int fresh = 0;
        foreach (env.model.reqs[c]) begin
          line_addr_t line = env.model.reqs[c].req.addr;
          if (lines_a.exists(line) && !sent.exists(line)) begin
            sent[line] = 1;
            fresh++;
          end
        end
        if (live > peak) peak = live;
        if (live > limit)
          env.model.error($sformatf(
                          "phase %0d: partition A holds %0d write-pull slots, more than its limit of %0d",
                          phase,
                          live,
                          limit
                          ));
        if (fresh > 0 && live == limit && pushed > sent.size()) squeezes++;
        env.wait_cycles(1);
      end
      begin
        for (int round = 0; round < rounds; round++) begin
          int    bank = crowd ? 0 : (round + phase) % int'(NumBanks);
          eng_op group[$];
          for (int w = 0; w < PullWriters; w++) begin
            int         index = round * PullWriters + w;
            line_addr_t line = line_at(env, bank, index % int'(env.cfg.bank_sets),
                                       2700 + 4 * phase + index / int'(env.cfg.bank_sets));
            line_t      data = tb_rand::line();
            eng_op      op = env.ports[w].write_bytes(line, data, '1, 0, axi_id_t'(w * 16 + round % 16));
            lines_a[line] = 1;
            data_of[line] = data;
            group.push_back(op);
            ops.push_back(op);
          end
          foreach (group[w]) env.ports[w].push(group[w]);
          pushed += PullWriters;
          foreach (group[w]) env.wait_op(group[w], 5000);
        end

        foreach (fillers[f]) begin
          bit one[line_addr_t];
          one[fillers[f]] = 1;
          if (tracker_reqs_of(env, one, 1) == 0)
            env.model.error($sformatf(
                            "phase %0d: line 0x%0h was pulled before the rounds ended, so partition A was not held below its limit",
                            phase,
                            fillers[f]
                            ));
        end
        for (int i = 0; i < 3; i++) env.ports[5+i].gen_mode = 0;
        watching = 0;
      end
    join

    foreach (ops[i]) env.wait_op(ops[i], hold + 2000);
    foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "non-allocating write");

    // each write pulled once, with its own data
    foreach (data_of[line]) begin
      int requests = reqs_on(env, line, start, D2hItoMWr);
      requests += reqs_on(env, line, start, D2hWrCur);
      requests += reqs_on(env, line, start, D2hWrInv);
      if (requests != 1)
        env.model.error(
            $sformatf(
            "phase %0d: line 0x%0h sent in %0d write requests, expected one", phase, line, requests
            ));
      if (env.host.host_value(line) != data_of[line])
        env.model.error(
            $sformatf("phase %0d: host memory of line 0x%0h is not the written line", phase, line));
    end

    $display(
        "[%0d] %s: phase %0d, reserves %0d and %0d, limit %0d, peak %0d, last slot taken %0d times with writes waiting",
        env.cycle, env.test_name, phase, reserve_a, reserve_b, limit, peak, squeezes);
    if (peak < limit)
      env.model.error($sformatf(
                      "phase %0d: partition A held at most %0d write-pull slots, never its limit of %0d",
                      phase,
                      peak,
                      limit
                      ));
    if (squeezes < PullRounds)
      env.model.error($sformatf(
                      "phase %0d: the last slot was taken with writes waiting only %0d times in %0d rounds",
                      phase,
                      squeezes,
                      rounds
                      ));
  endtask

  static task automatic t_pull_second_offer(tb_env env);
    int part_a = part_of(env, 1);
    int part_b = part_of(env, 2);
    if (env.cfg.num_partitions < 3 || env.cfg.num_ports < 8) begin
      env.model.error("pull_second_offer needs three partitions and eight ports");
      env.finish();
    end
    env.cfg.valid_gap_max  = 0;
    env.cfg.split_pull_pct = 0;
    env.cfg.max_writes     = 16;
    start_up(env);
    for (int p = 0; p < 5; p++) env.set_port_part(p, part_a);
    for (int p = 5; p < 8; p++) env.set_port_part(p, part_b);

    // A's limit from its reserve and one unreserved slot, from unreserved
    // slots alone, and from its reserve and two unreserved slots, each with
    // one slot left. Then three slots left of an unreserved 30, five free in
    // the pool, beside B's hits.
    pull_second_phase(env, part_a, part_b, 4, 27, 1, 0, 0);
    pull_second_phase(env, part_a, part_b, 0, 26, 1, 0, 1);
    pull_second_phase(env, part_a, part_b, 2, 28, 1, 0, 2);
    pull_second_phase(env, part_a, part_b, 0, 2, 3, 1, 3);

    env.set_evict(part_a, 0, 0);
    env.set_evict(part_b, 0, 0);
    env.finish();
  endtask

  // ===========================================================================
  // GO with a state the request does not allow
  // ===========================================================================
  // One case per reset, so each is the first error in PROTO_ERR_LOG. A read
  // tracker completes as with GO-I, and any other message is dropped.
  static task automatic t_proto_go_state(tb_env env);
    eng_op      op;
    pin_req     r;
    int         narrow = part_of(env, 1);
    start_up(env);
    env.csr_write(CoverRegIrqEnable, 32'h1 << CoverIrqProto);

    // RdShared answered GO-E and GO-M: data once, not cached
    for (int k = 0; k < 2; k++) begin
      line_addr_t line = line_at(env, k, 10, 2700);
      string      what = $sformatf("RdShared with GO-%s", k == 0 ? "E" : "M");
      env.host.forced_go_valid = 1;
      env.host.forced_go       = GoI;
      env.host.pin_go_valid    = 1;
      env.host.pin_go_opcode   = D2hRdShared;
      env.host.pin_go_state    = (k == 0) ? GoE : GoM;
      env.read_line(0, line, 1, op);
      expect_resp(env, op, AxiRespOkay, what);
      r = last_req(env, line, D2hRdShared);
      expect_proto(env, ProtoGoState, r.req.cqid, what);
      env.read_line(1, line, 1, op);
      if (reqs_on(env, line, 0, D2hRdShared) != 2)
        env.model.error($sformatf(
                        "%s: line 0x%0h served from the cache afterwards (%0d RdShared)",
                        what,
                        line,
                        reqs_on(
                            env, line, 0, D2hRdShared
                        )
                        ));
      fresh_epoch(env);
    end

    // any GO for RdCurr, ahead of its data
    begin
      line_addr_t line = line_at(env, 2, 10, 2700);
      env.cfg.lat_min = 200;
      env.cfg.lat_max = 200;
      op = env.port_agent(0).read_line(line, 0, 8'h21);
      env.port_agent(0).push(op);
      wait_request(env, line, D2hRdCurr, r);
      send_raw_rsp(env, H2dGo, GoI, r.req.cqid);
      env.wait_op(op);
      expect_resp(env, op, AxiRespOkay, "RdCurr with a GO");
      expect_proto(env, ProtoGoState, r.req.cqid, "RdCurr with a GO");
      env.cfg.lat_min = 2;
      env.cfg.lat_max = 40;
      fresh_epoch(env);
    end

    // RdOwn answered GO-S: as GO-I, the write is sent again as WrInv
    begin
      line_addr_t line = line_at(env, 3, 10, 2700);
      longint     from = env.cycle;
      env.host.forced_go_valid = 1;
      env.host.forced_go       = GoI;
      env.host.pin_go_valid    = 1;
      env.host.pin_go_opcode   = D2hRdOwn;
      env.host.pin_go_state    = GoS;
      env.write_bytes(0, line, tb_rand::line(), 64'h0000_ff00_0000_00ff, 1, op);
      expect_resp(env, op, AxiRespOkay, "RdOwn with GO-S");
      r = last_req(env, line, D2hRdOwn);
      expect_proto(env, ProtoGoState, r.req.cqid, "RdOwn with GO-S");
      if (reqs_on(env, line, from, D2hWrInv) != 1)
        env.model.error($sformatf(
                        "RdOwn with GO-S: %0d WrInv for line 0x%0h, expected the write sent again once",
                        reqs_on(
                            env, line, from, D2hWrInv
                        ),
                        line
                        ));
      env.read_line(1, line, 1, op);
      fresh_epoch(env);
    end

    // ItoMWr given GO-S ahead of its own GO_WritePull
    begin
      line_addr_t line = line_at(env, 0, 11, 2700);
      env.cfg.lat_min = 200;
      env.cfg.lat_max = 200;
      env.cfg.split_pull_pct = 0;
      op = env.port_agent(0).write_bytes(line, tb_rand::line(), '1, 0, 8'h22);
      env.port_agent(0).push(op);
      wait_request(env, line, D2hItoMWr, r);
      send_raw_rsp(env, H2dGo, GoS, r.req.cqid);
      env.wait_op(op);
      expect_resp(env, op, AxiRespOkay, "ItoMWr after a dropped GO-S");
      expect_proto(env, ProtoGoState, r.req.cqid, "ItoMWr with GO-S");
      env.cfg.lat_min = 2;
      env.cfg.lat_max = 40;
      env.cfg.split_pull_pct = 50;
      env.read_line(1, line, 1, op);
      fresh_epoch(env);
    end

    // DirtyEvict given GO-E ahead of its own answer
    begin
      line_addr_t victim = line_at(env, 1, 11, 2700);
      line_addr_t other = line_at(env, 1, 11, 2701);
      env.set_port_part(0, narrow);
      env.set_way_mask(narrow, 8'h01);
      env.write_bytes(0, victim, tb_rand::line(), 64'h00ff_00ff, 1, op);
      env.host.hold_evict_cycles = 300;
      op = env.port_agent(0).read_line(other, 1, 8'h23);
      env.port_agent(0).push(op);
      wait_request(env, victim, D2hDirtyEvict, r);
      send_raw_rsp(env, H2dGo, GoE, r.req.cqid);
      env.wait_op(op);
      env.wait_quiet();
      env.host.hold_evict_cycles = 0;
      expect_proto(env, ProtoGoState, r.req.cqid, "DirtyEvict with GO-E");
      env.set_way_mask(narrow, 8'hff);
      env.read_line(1, victim, 1, op);
    end
    env.finish();
  endtask

  // ===========================================================================
  // Second H2D Data for one tracker
  // ===========================================================================
  // The host sends data first and holds the GO, and a second data message
  // with other contents arrives in between. It is dropped, so the engine sees
  // the first data only.
  static task automatic t_proto_data_twice(tb_env env);
    eng_op  op;
    pin_req r;
    start_up(env);
    env.csr_write(CoverRegIrqEnable, 32'h1 << CoverIrqProto);
    env.cfg.order_mode        = 2;
    env.host.hold_go_cycles   = 200;
    for (int k = 0; k < 2; k++) begin
      line_addr_t      line = line_at(env, k, 12, 2750);
      d2h_req_opcode_e opcode = (k == 0) ? D2hRdShared : D2hRdOwn;
      string           what = $sformatf("second data for %s", opcode.name());
      if (k == 0) op = env.port_agent(0).read_line(line, 1, 8'h24);
      else
        op = env.port_agent(
            0
        ).write_bytes(
            line, tb_rand::line(), 64'hf0f0_0000_0000_0f0f, 1, 8'h25
        );
      env.port_agent(0).push(op);
      wait_request(env, line, opcode, r);
      while (!r.data_seen) env.wait_cycles(1);
      if (r.go_seen)
        env.model.error($sformatf("%s: GO sent before the second data could be", what));
      send_raw_data(env, r.req.cqid);
      env.wait_op(op);
      expect_resp(env, op, AxiRespOkay, what);
      expect_proto(env, ProtoDataTwice, r.req.cqid, what);
      env.read_line(1, line, 1, op);
      if (reqs_any(env, line, 0) != 1)
        env.model.error($sformatf("%s: line 0x%0h not cached after its GO", what, line));
      if (k == 0) fresh_epoch(env);
    end
    env.host.hold_go_cycles = 0;
    env.cfg.order_mode      = 0;
    env.finish();
  endtask

  // ===========================================================================
  // Interrupt event in the cycle of the clearing write
  // ===========================================================================
  // A protocol error on H2D Rsp is swept across the write that clears the
  // set protocol bit, one cycle apart each time. Events ahead of the clear
  // leave the bit clear and later ones leave it set. At the first distance
  // that leaves it set, event and clear meet in one cycle, so irq must not
  // drop at all. Were the clear to win that cycle, the first set case would
  // be an event one cycle after the clear, with irq low for a cycle.
  static task automatic t_irq_clear_same_cycle(tb_env env);
    bit          watching = 1;
    int          tick = 0;
    bit          irq_at[$];
    int          rsp_ticks[$];
    int          clear_ticks[$];
    int          distances[$];
    bit          ends_set[$];
    bit          dropped[$];
    int          sent = 0;
    int          boundary = -1;
    logic [31:0] value;
    start_up(env);
    env.csr_write(CoverRegIrqEnable, 32'h1 << CoverIrqProto);
    fork
      while (watching) begin
        @(negedge env.hvif.clk);
        #(HalfPeriodTb - 1);
        irq_at.push_back(env.apb.vif.irq === 1'b1);
        if (env.hvif.h2d_rsp_valid === 1'b1) rsp_ticks.push_back(tick);
        if (env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1 && env.apb.vif.pwrite === 1'b1 &&
            env.apb.vif.paddr == CoverRegIrqStatus)
          clear_ticks.push_back(tick);
        tick++;
      end
      begin
        for (int shift = -12; shift <= 12; shift++) begin
          int    first_rsp;
          int    first_clear;
          int    clear_at;
          int    wait_limit = 0;
          bit    low = 0;
          string trace = "";

          // protocol bit set first
          send_raw_rsp(env, H2dGo, GoS, tracker_cqid(120));
          sent++;
          while (env.apb.vif.irq !== 1'b1 && wait_limit < 50) begin
            env.wait_cycles(1);
            wait_limit++;
          end
          env.wait_cycles(3);

          // clearing write and a new event
          first_rsp   = rsp_ticks.size();
          first_clear = clear_ticks.size();
          fork
            begin
              if (shift < 0) env.wait_cycles(-shift);
              env.csr_write(CoverRegIrqStatus, 32'h1 << CoverIrqProto);
            end
            begin
              if (shift > 0) env.wait_cycles(shift);
              send_raw_rsp(env, H2dGo, GoS, tracker_cqid(121));
            end
          join
          sent++;
          env.wait_cycles(30);
          env.csr_read(CoverRegIrqStatus, value);
          clear_at = clear_ticks[first_clear];
          for (int t = clear_at; t <= clear_at + 6; t++) if (!irq_at[t]) low = 1;
          for (int t = clear_at - 4; t <= clear_at + 6; t++) trace = {trace, irq_at[t] ? "1" : "0"};
          distances.push_back(rsp_ticks[first_rsp] - clear_at);
          ends_set.push_back(value[CoverIrqProto]);
          dropped.push_back(low);
          $display(
              "[%0d] %s: event on H2D Rsp %0d cycles from the clear, irq from 4 cycles before the clear %s, status bit %0b",
              env.cycle, env.test_name, rsp_ticks[first_rsp] - clear_at, trace,
              value[CoverIrqProto]);
          if (value[CoverIrqProto]) env.csr_write(CoverRegIrqStatus, 32'h1 << CoverIrqProto);
          env.wait_cycles(5);
        end
        watching = 0;
      end
    join

    // cleared up to one distance, set from the next on
    foreach (distances[i]) begin
      if (i > 0 && distances[i] <= distances[i-1])
        env.model.error($sformatf(
                        "sweep distances not rising: %0d after %0d", distances[i], distances[i-1]));
      if (ends_set[i] && boundary < 0) boundary = i;
      if (!ends_set[i] && boundary >= 0)
        env.model.error($sformatf(
                        "event %0d cycles from the clear left the bit clear, after an earlier one left it set",
                        distances[i]
                        ));
    end
    if (boundary <= 0) begin
      env.model.error(
          "the sweep did not reach both an event cleared by the write and one left set");
    end else if (dropped[boundary]) begin
      env.model.error($sformatf(
                      "first event left set (%0d cycles from the clear) dropped irq for a cycle, so the clear won the cycle they met in",
                      distances[boundary]
                      ));
    end
    expect_reg(env, CoverRegProtoCount, 32'(sent), "PROTO_ERR_COUNT after the sweep");
    env.finish();
  endtask

  // ===========================================================================
  // 48-bit counter read while it moves
  // ===========================================================================
  // The tracker-full counter of a partition capped at one tracker moves once
  // per cycle while a second read waits. A carry into the high word is not
  // reached: the counters are read-only and this one would need 2^32 cycles.
  static task automatic t_counter_latch(tb_env env);
    int          part = part_of(env, 3);
    int          port = port_of(env, 3);
    logic [11:0] low_addr = 12'('h400 + 64 * part + 8 * CountFull);
    longint      last_low = -1;
    longint      last_at = -1;
    longint      settled;
    longint      again;
    eng_op       ops[$];
    start_up(env);
    env.set_port_part(port, part);
    env.set_trackers(part, 0, 1);
    env.host.hold_shared_cycles = 3000;
    for (int i = 0; i < 2; i++) begin
      eng_op op = env.port_agent(port).read_line(line_at(env, i, 14, 2800), 1, axi_id_t'('h30 + i));
      env.port_agent(port).push(op);
      ops.push_back(op);
    end
    env.wait_cycles(100);

    for (int i = 0; i < 24; i++) begin
      logic [31:0] low;
      logic [31:0] high;
      longint      at;
      env.csr_read(low_addr, low);
      at = env.cycle;
      env.wait_cycles(int'(tb_rand::below(40)));
      env.csr_read(low_addr + 12'h4, high);
      if (high != 32'h0)
        env.model.error(
            $sformatf("tracker-full counter high word 0x%08h, expected 0 below 2^32 counts", high));
      if (last_low >= 0 && longint'(low) - last_low != at - last_at)
        env.model.error($sformatf(
                        "tracker-full counter moved by %0d in %0d cycles with a request waiting",
                        longint'(low) - last_low,
                        at - last_at
                        ));
      last_low = longint'(low);
      last_at  = at;
    end

    env.set_trackers(part, 0, int'(env.cfg.num_trackers));
    env.host.hold_shared_cycles = 0;
    foreach (ops[i]) env.wait_op(ops[i], 10000);
    env.wait_quiet();
    env.read_counter(part, CountFull, settled);
    env.wait_cycles(50);
    env.read_counter(part, CountFull, again);
    if (again != settled)
      env.model.error(
          $sformatf(
          "tracker-full counter moved from %0d to %0d with nothing waiting", settled, again));
    if (settled < last_low)
      env.model.error($sformatf("tracker-full counter went back from %0d to %0d", last_low, settled
                      ));
    env.finish();
  endtask

  // ===========================================================================
  // Port full at 32 line requests
  // ===========================================================================
  // The host holds every answer, so no line request of the port completes
  // before its 32 line requests are accepted. The next address must wait on
  // its channel until the first of them completes.
  static task automatic t_port_full(tb_env env);
    start_up(env);
    env.cfg.valid_gap_max = 0;
    env.host.hold_shared_cycles = 400;
    env.host.hold_own_cycles    = 400;
    for (int round = 0; round < 4; round++) begin
      eng_op  ops[$];
      int     accepted = 0;
      longint from = env.cycle;
      longint released;
      int     lines_of_op[$];
      string  shapes[4] = '{"one-line reads", "one-line writes", "four-line read bursts", "reads and writes"};
      for (int i = 0; i < 34; i++) begin
        line_addr_t line = line_at(env, i % 4, (i / 4) % 64, 2900 + round * 4);
        eng_op      op;
        int         lines = 1;
        case (round)
          0: op = env.port_agent(0).read_line(line, 1, axi_id_t'(i % 8));
          1: op = env.port_agent(0).write_bytes(line, tb_rand::line(), 64'h00ff_0000_ff00_00ff, 1, axi_id_t'(i % 8));
          2: begin
            if (i >= 9) continue;
            line = line_at(env, 0, 4 * i, 2900 + round * 4);
            if (i < 8) begin
              op    = env.port_agent(0).make(0, paddr_of(line), 7, 5, AxiBurstIncr, 4'b1111, axi_id_t'(i % 8));
              lines = 4;
            end else begin
              op = env.port_agent(0).read_line(line_at(env, 0, 40, 2900 + round * 4), 1, 8'h9);
            end
          end
          default:
            if (i % 3 == 0) op = env.port_agent(0).read_line(line, 1, axi_id_t'(i % 8));
            else op = env.port_agent(0).write_bytes(line, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1,
                                                    axi_id_t'(8 + i % 8));
        endcase
        if (round < 3 && i == 33) continue;
        env.port_agent(0).push(op);
        ops.push_back(op);
        lines_of_op.push_back(lines);
      end

      // accepted before the first completion
      released = first_done(env, from);
      while (released == Never) begin
        env.wait_cycles(1);
        released = first_done(env, from);
        if (env.cycle - from > 5000) break;
      end
      foreach (ops[i])
      if (ops[i].t_addr > 0 && ops[i].t_addr < released) accepted += lines_of_op[i];
      $display("[%0d] %s: %s, %0d line requests accepted before the first completion at %0d",
               env.cycle, env.test_name, shapes[round], accepted, released);
      if (accepted != int'(PortOutstanding))
        env.model.error($sformatf(
                        "%s: port accepted %0d line requests before any completed, expected %0d",
                        shapes[round],
                        accepted,
                        PortOutstanding
                        ));
      foreach (ops[i]) env.wait_op(ops[i], 20000);
      foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, shapes[round]);
      env.wait_quiet();
    end
    env.host.hold_shared_cycles = 0;
    env.host.hold_own_cycles    = 0;
    env.finish();
  endtask

  // ===========================================================================
  // RdAny answered with GO-M
  // ===========================================================================
  // The line is installed M with the host's data: reads and writes hit, a
  // snoop forwards it, and as a victim it leaves as DirtyEvict.
  static task automatic t_rdany_go_m(tb_env env);
    int part = part_of(env, 1);
    start_up(env);
    read_any_on(env, 1);
    for (int i = 0; i < 4; i++) begin
      line_addr_t line = line_at(env, i, 20 + i, 2950);
      line_addr_t other = line_at(env, i, 20 + i, 2951);
      longint     from = env.cycle;
      eng_op      op;
      pin_req     r;
      host_txn    t;
      if (i == 3) env.set_way_mask(part, 8'h01);
      env.host.forced_go_valid = 1;
      env.host.forced_go       = GoM;
      env.read_line(1, line, 1, op);
      expect_resp(env, op, AxiRespOkay, "read answered GO-M");
      r = last_req(env, line, D2hRdAny);
      if (r == null || r.go_state != GoM) begin
        env.model.error($sformatf("line 0x%0h: no RdAny answered GO-M", line));
        continue;
      end
      env.read_line(1, line, 1, op);
      if (reqs_any(env, line, from) != 1)
        env.model.error($sformatf("line 0x%0h: read after GO-M was not a hit", line));
      case (i)
        0: begin
          t = env.host.snoop(line, SnpData);
          expect_snoop(env, t, MesiM, MesiS, 1, "SnpData after GO-M");
          env.read_line(2, line, 1, op);
          if (reqs_any(env, line, from) != 1)
            env.model.error($sformatf("line 0x%0h: read of the S line left by SnpData missed", line
                            ));
        end
        1: begin
          t = env.host.snoop(line, SnpInv);
          expect_snoop(env, t, MesiM, MesiI, 1, "SnpInv after GO-M");
          env.read_line(2, line, 1, op);
          if (reqs_any(env, line, from) != 2)
            env.model.error($sformatf("line 0x%0h: read after SnpInv did not miss", line));
        end
        2: begin
          env.write_bytes(1, line, tb_rand::line(), 64'h0f00_0000_0000_f000, 1, op);
          if (reqs_any(env, line, from) != 1)
            env.model.error($sformatf("line 0x%0h: write to the M line went to the host", line));
          t = env.host.snoop(line, SnpCur);
          expect_snoop(env, t, MesiM, MesiS, 1, "SnpCur after GO-M and a write");
        end
        default: begin
          env.cfg.rdany_s_pct = 100;
          env.read_line(1, other, 1, op);
          env.wait_quiet();
          if (reqs_on(
                  env, line, from, D2hDirtyEvict
              ) != 1 || reqs_on(
                  env, line, from, D2hCleanEvict
              ) != 0)
            env.model.error($sformatf(
                            "line 0x%0h held M after GO-M left with %0d DirtyEvict and %0d CleanEvict",
                            line,
                            reqs_on(
                                env, line, from, D2hDirtyEvict
                            ),
                            reqs_on(
                                env, line, from, D2hCleanEvict
                            )
                            ));
          env.set_way_mask(part, 8'hff);
          env.read_line(2, line, 1, op);
        end
      endcase
    end
    env.finish();
  endtask

  // ===========================================================================
  // Port weight of 0
  // ===========================================================================
  // Four ports write-hit lines of one bank. The port at weight 0 must take the
  // share of a port at weight 1, once in each weight register.
  static task automatic t_weight_zero(tb_env env);
    logic [7:0] phase_weights[2][8] = '{'{8'd0, 8'd1, 8'd2, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1},
                                       '{8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd2, 8'd1, 8'd0}};
    int         zero_port[2] = '{0, 7};
    int         one_port[2] = '{1, 4};
    if (!eight_ports(env, "weight_zero")) env.finish(0, "built with fewer than eight ports");
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.max_writes    = 16;
    env.watchdog_limit    = 2 * longint'(RulesShareWindow) + 100000;
    start_up(env);
    for (int i = 0; i < 32; i++) begin
      eng_op op;
      env.write_bytes(i % 8, line_at(env, 0, 0, 3000) + line_addr_t'(i * NumBanks), tb_rand::line(),
                      '1, 1, op);
    end

    for (int phase = 0; phase < 2; phase++) begin
      logic [7:0] weights[8];
      int         first = 4 * phase;
      longint     counts[8];
      real        total = 0.0;
      real        weight_sum = 0.0;
      for (int p = 0; p < 8; p++) weights[p] = phase_weights[phase][p];
      env.set_weights(weights);
      expect_reg(env, CoverRegWeightLow, {weights[3], weights[2], weights[1], weights[0]},
                 "WRR_WEIGHT_LO");
      expect_reg(env, CoverRegWeightHigh, {weights[7], weights[6], weights[5], weights[4]},
                 "WRR_WEIGHT_HI");
      for (int p = first; p < first + 4; p++)
      set_gen(env, p, 4, line_at(env, 0, 0, 3000), 32, NumBanks);
      env.wait_cycles(2000);
      lines_window(env, first, first + 3, RulesShareWindow, counts);
      for (int p = first; p < first + 4; p++) begin
        total += real'(counts[p]);
        weight_sum += real'(weights[p] == 0 ? 8'd1 : weights[p]);
      end
      for (int p = first; p < first + 4; p++) begin
        real share = total * real'(weights[p] == 0 ? 8'd1 : weights[p]) / weight_sum;
        real dev = deviation(real'(counts[p]), share);
        $display(
            "weight_zero phase %0d: port %0d weight %0d completions %0d share %0.1f deviation %0.2f%%",
            phase, p, weights[p], counts[p], share, dev);
        if (dev > real'(FairnessBound))
          env.model.error($sformatf(
                          "port %0d at weight %0d: %0d completions, %0.2f%% off its share of %0.1f",
                          p,
                          weights[p],
                          counts[p],
                          dev,
                          share
                          ));
      end
      env.measure($sformatf("weight_zero_%0d", phase), deviation(
                  real'(counts[zero_port[phase]]), real'(counts[one_port[phase]])));
      env.stop_traffic();
      env.wait_quiet(100000);
    end
    env.finish();
  endtask

  // ===========================================================================
  // DR-03: a snoop meets the victim move of a miss
  // ===========================================================================
  // A one-way partition holds dirty line Y. A read miss to X in the same set
  // moves Y to the eviction buffer while a SnpInv to Y arrives, swept over
  // the cycles around the move. Y's data must reach the host once. Then two
  // reads of one line a cycle apart must share one request.
  static task automatic t_dr03_victim_snoop(tb_env env);
    int narrow = part_of(env, 1);
    start_up(env);
    env.cfg.valid_gap_max = 0;
    env.set_port_part(0, narrow);
    env.set_way_mask(narrow, 8'h01);
    env.host.hold_evict_cycles = 300;
    for (int shift = -10; shift <= 10; shift++) begin
      int         index = shift + 10;
      line_addr_t dirty = line_at(env, index % 4, 8 + index % 24, 3100 + 2 * index);
      line_addr_t miss = line_at(env, index % 4, 8 + index % 24, 3101 + 2 * index);
      eng_op      op;
      host_txn    t;
      env.write_bytes(0, dirty, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1, op);
      env.wait_cycles(10);
      op = env.port_agent(0).read_line(miss, 1, 8'h31);
      if (shift < 0) begin
        t = env.host.snoop_now(dirty, SnpInv);
        env.wait_cycles(-shift);
        env.port_agent(0).push(op);
      end else begin
        env.port_agent(0).push(op);
        env.wait_cycles(shift);
        t = env.host.snoop_now(dirty, SnpInv);
      end
      env.wait_op(op);
      env.wait_txn(t);
      $display("[%0d] %s: snoop at %0d, miss address at %0d, answered %s->%s fwd %0b", env.cycle,
               env.test_name, t.t_snoop, op.t_addr, mesi_name(t.rsp.prior_state), mesi_name(
               t.rsp.final_state), t.rsp.fwd_data);
      if (t.rsp.prior_state != MesiM || t.rsp.final_state != MesiI || !t.rsp.fwd_data)
        env.model.error($sformatf(
                        "SnpInv to dirty line 0x%0h %0d cycles from the miss that evicts it answered %s->%s fwd %0b",
                        dirty,
                        shift,
                        mesi_name(
                            t.rsp.prior_state
                        ),
                        mesi_name(
                            t.rsp.final_state
                        ),
                        t.rsp.fwd_data
                        ));
      env.wait_quiet();
      env.read_line(1, dirty, 1, op);
    end
    env.host.hold_evict_cycles = 0;
    env.set_way_mask(narrow, 8'hff);

    // two reads of one line, from two ports and from one port
    for (int shift = 0; shift < 4; shift++) begin
      for (int same = 0; same < 2; same++) begin
        line_addr_t line = line_at(env, shift, 40 + same, 3150);
        int         second = (same == 1) ? 1 : 2;
        eng_op      first_op = env.port_agent(1).read_line(line, 1, 8'h32);
        eng_op      second_op = env.port_agent(second).read_line(line, 1, 8'h33);
        env.port_agent(1).push(first_op);
        env.wait_cycles(shift);
        env.port_agent(second).push(second_op);
        env.wait_op(first_op);
        env.wait_op(second_op);
        if (reqs_any(env, line, 0) != 1)
          env.model.error($sformatf(
                          "reads of line 0x%0h %0d cycles apart from %s sent %0d requests",
                          line,
                          shift,
                          (same == 1) ? "one port" : "two ports",
                          reqs_any(
                              env, line, 0
                          )
                          ));
      end
    end
    env.finish();
  endtask

  // ===========================================================================
  // DR-04: a burst whose first line misses behind later hits
  // ===========================================================================
  // Lines 1 to 7 of an eight-line burst are cached, line 0 (and in some rounds
  // line 4) is not. RREADY is held low, so the hits fill the return slots.
  // The fill must still find the slot kept for the next line, a snoop to the
  // missed line is answered without the engine, and the burst completes once
  // RREADY rises.
  static task automatic t_dr04_burst_slots(tb_env env);
    start_up(env);
    env.cfg.valid_gap_max = 0;
    env.cfg.lat_min = 30;
    env.cfg.lat_max = 60;
    for (int round = 0; round < 6; round++) begin
      line_addr_t first = line_at(env, 0, 0, 3200 + round);
      bit         second_miss = round % 2 == 1;
      eng_op      op;
      eng_op      burst;
      pin_req     r;
      host_txn    t;
      longint     answered_from;
      for (int k = 1; k < 8; k++)
      if (!(second_miss && k == 4)) env.read_line(1, first + line_addr_t'(k), 1, op);
      env.cfg.order_mode = round % 3;
      env.cfg.ready_pct  = 0;
      burst = env.port_agent(0).make(0, paddr_of(first), 15, 5, AxiBurstIncr, 4'b1111, 8'h40);
      env.port_agent(0).push(burst);
      wait_request(env, first, D2hRdShared, r);

      // the snoop follows the GO and data, so it meets the fill and the replay
      while (r.time_done < 0) env.wait_cycles(1);
      t = env.host.snoop(first, round < 3 ? SnpInv : SnpData);
      env.wait_txn(t, 1000);
      answered_from = (r.time_done > t.t_snoop) ? r.time_done : t.t_snoop;
      if (r.time_done < 0 || t.t_rsp - answered_from > longint'(RulesSnoopBound))
        env.model.error($sformatf(
                        "round %0d: snoop to line 0x%0h answered at %0d, the request done at %0d and the snoop sent at %0d",
                        round,
                        first,
                        t.t_rsp,
                        r.time_done,
                        t.t_snoop
                        ));
      if (burst.done)
        env.model.error($sformatf("round %0d: burst completed with RREADY low", round));
      env.wait_cycles(100 + 100 * (round % 3));
      env.cfg.ready_pct = (round < 3) ? 100 : 40;
      env.wait_op(burst);
      expect_resp(env, burst, AxiRespOkay, "burst over a miss and hits");
      env.cfg.ready_pct = 80;
      env.wait_quiet();
    end
    env.cfg.order_mode = 0;
    env.finish();
  endtask

  // ===========================================================================
  // DR-05: tag writes beside lookups of the same sets
  // ===========================================================================
  // Partition A (ways 0 to 3) reads its resident lines of sets 0 to 15 of
  // every bank without pause. Partition B (ways 4 to 7) misses in the same
  // sets, one port per bank, and reads each new line twice. A's lines must
  // never miss, and B's second read must hit.
  // One port of partition B misses in the sets of one bank, reading each line twice
  static task automatic tag_write_stream(tb_env env, int bank, longint from);
    for (int j = 0; j < 128; j++) begin
      line_addr_t line = line_at(env, bank, j % 16, 3400 + j / 16);
      eng_op      op;
      env.read_line(4 + bank, line, 1, op);
      env.read_line(4 + bank, line, 1, op);
      if (reqs_any(env, line, from) != 1)
        env.model.error($sformatf(
                        "line 0x%0h of partition B: %0d requests for a miss and a read right after",
                        line,
                        reqs_any(
                            env, line, from
                        )
                        ));
    end
  endtask

  static task automatic t_dr05_tag_lookup(tb_env env);
    int         part_a = part_of(env, 1);
    int         part_b = part_of(env, 2);
    line_addr_t resident[$];
    eng_op      ops[$];
    longint     from;
    if (env.cfg.num_partitions < 3 || env.cfg.num_ports < 8) begin
      env.model.error("dr05_tag_lookup needs three partitions and eight ports");
      env.finish();
    end
    start_up(env);
    env.cfg.valid_gap_max = 0;
    for (int p = 0; p < 4; p++) env.set_port_part(p, part_a);
    for (int p = 4; p < 8; p++) env.set_port_part(p, part_b);
    env.set_way_mask(part_a, 8'h0f);
    env.set_way_mask(part_b, 8'hf0);
    for (int i = 0; i < 256; i++) begin
      line_addr_t line = line_at(env, i % 4, (i / 4) % 16, 3300 + i / 64);
      eng_op      op = env.ports[i % 4].read_line(line, 1, axi_id_t'('h10 + i % 4));
      env.ports[i%4].push(op);
      ops.push_back(op);
      resident.push_back(line);
    end
    foreach (ops[i]) env.wait_op(ops[i]);
    env.wait_quiet();
    from = env.cycle;

    for (int p = 0; p < 4; p++) begin
      env.ports[p].gen_mode      = 3;
      env.ports[p].gen_pct       = 100;
      env.ports[p].region_base   = line_at(env, 0, 0, 3300 + p);
      env.ports[p].region_lines  = 64;
      env.ports[p].stream_stride = 1;
    end
    fork
      tag_write_stream(env, 0, from);
      tag_write_stream(env, 1, from);
      tag_write_stream(env, 2, from);
      tag_write_stream(env, 3, from);
    join
    env.stop_traffic();
    env.wait_quiet();
    foreach (resident[i])
      if (reqs_any(env, resident[i], from) != 0)
        env.model.error(
            $sformatf("resident line 0x%0h of partition A missed beside B's tag writes", resident[i]
            ));
    env.set_way_mask(part_a, 8'hff);
    env.set_way_mask(part_b, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // DR-17: lookup rate of a bank with tag writes
  // ===========================================================================
  // Seven ports read resident lines of bank 0 in way group 0. The bank's
  // lookups per cycle are measured alone, then with port 7 streaming misses
  // into way group 1 of the same bank, where each miss writes a tag. A miss
  // takes two lookups (the miss and the read re-presented after the fill).
  // Port 7 has weight 8, so that about a quarter of the cycles write a tag.
  static task automatic t_dr17_tag_write_rate(tb_env env);
    logic [7:0] miss_weight[8] = '{8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd8};
    int         part_a = part_of(env, 1);
    int         part_b = part_of(env, 2);
    longint     counts[8];
    real        alone;
    real        shared;
    eng_op      ops[$];
    if (!eight_ports(env, "dr17_tag_write_rate"))
      env.finish(0, "built with fewer than eight ports");
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.max_reads     = 32;
    env.watchdog_limit    = 2 * longint'(RulesRateWindow) + 100000;
    start_up(env);
    for (int p = 0; p < 7; p++) env.set_port_part(p, part_a);
    env.set_port_part(7, part_b);
    env.set_way_mask(part_a, 8'h0f);
    env.set_way_mask(part_b, 8'hf0);
    env.set_weights(miss_weight);
    for (int i = 0; i < 256; i++) begin
      line_addr_t line = line_at(env, 0, i % 64, 3500 + i / 64);
      eng_op      op = env.ports[i % 7].read_line(line, 1, axi_id_t'('h10 + i % 4));
      env.ports[i%7].push(op);
      ops.push_back(op);
    end
    foreach (ops[i]) env.wait_op(ops[i]);
    env.wait_quiet();

    for (int p = 0; p < 7; p++) set_gen(env, p, 3, line_at(env, 0, 0, 3500 + p % 4), 64, NumBanks);
    env.wait_cycles(1000);
    lines_window(env, 0, 6, RulesRateWindow, counts);
    alone = 0.0;
    for (int p = 0; p < 7; p++) alone += real'(counts[p]);
    alone = alone / real'(RulesRateWindow);

    set_gen(env, 7, 2, line_at(env, 0, 0, 3600), 0, NumBanks);
    env.wait_cycles(2000);
    lines_window(env, 0, 7, RulesRateWindow, counts);
    shared = 2.0 * real'(counts[7]);
    for (int p = 0; p < 7; p++) shared += real'(counts[p]);
    shared = shared / real'(RulesRateWindow);
    $display("DR-17: bank 0 lookups per cycle %0.4f alone, %0.4f with %0.4f misses per cycle",
             alone, shared, real'(counts[7]) / real'(RulesRateWindow));
    env.measure("dr17_lookups_alone", alone);
    env.measure("dr17_lookups_with_misses", shared);
    if (counts[7] == 0) env.model.error("the miss stream completed nothing");
    env.stop_traffic();
    env.wait_quiet(100000);
    env.set_way_mask(part_a, 8'hff);
    env.set_way_mask(part_b, 8'hff);
    env.finish(shared >= alone - RulesRateSlack, $sformatf(
               "bank 0 served %0.4f lookups per cycle with tag writes, %0.4f without", shared, alone
               ));
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_rules_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "tracker_reserve":       t_tracker_reserve(env);
      "pull_reserve":          t_pull_reserve(env);
      "pull_second_offer":     t_pull_second_offer(env);
      "proto_go_state":        t_proto_go_state(env);
      "proto_data_twice":      t_proto_data_twice(env);
      "irq_clear_same_cycle":  t_irq_clear_same_cycle(env);
      "counter_latch":         t_counter_latch(env);
      "port_full":             t_port_full(env);
      "rdany_go_m":            t_rdany_go_m(env);
      "weight_zero":           t_weight_zero(env);
      "dr03_victim_snoop":     t_dr03_victim_snoop(env);
      "dr04_burst_slots":      t_dr04_burst_slots(env);
      "dr05_tag_lookup":       t_dr05_tag_lookup(env);
      "dr17_tag_write_rate":   t_dr17_tag_write_rate(env);
      default:                 found = 0;
    endcase
  endtask
