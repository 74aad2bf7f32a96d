// -----------------------------------------------------------------------------
// tests_vpark.svh : snoop parks at wakes, held B and held atomic R
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int VparkSnoopBound = 40;
  localparam int VparkOffsets = 7;
  localparam int VparkLatency = 40;
  localparam int VparkMergeDelay = 8;
  localparam int VparkHeldReads = 2;
  localparam int VparkWaitLimit = 2000;
  localparam int VparkCaseTag = 6100;
  localparam int VparkResidentTag = 6200;
  localparam int VparkResidentSet = 56;

  localparam int VparkRead = 0;
  localparam int VparkWrite = 1;
  localparam int VparkAtomic = 2;
  localparam int VparkKinds = 3;

  localparam int VparkCycles = 20000;
  localparam int VparkTrafficPct = 30;
  localparam int VparkBlockTag = 6400;
  localparam int VparkWritesMin = 150;
  localparam int VparkSnoopsMin = 40;
  localparam int VparkHeldMin = 20;

  localparam int VparkEvictRounds = 6;
  localparam int VparkEvictHold = 120;
  localparam int VparkEvictTag = 6600;

  // ===========================================================================
  // Run state of the held-B run
  // ===========================================================================
  static eng_op  vpark_writes[$];
  static longint vpark_valid[$];
  static int     vpark_port_write[MaxPorts];
  static int     vpark_judged;
  static longint vpark_worst;
  static int     vpark_held_answers;
  static string  vpark_late[$];

  // ===========================================================================
  // Helpers
  // ===========================================================================
  static function automatic string vpark_kind_name(int kind);
    case (kind)
      VparkRead:  return "read with merged reads";
      VparkWrite: return "partial write with merged reads";
      default:    return "atomic with merged reads";
    endcase
  endfunction

  // Strings picked as strings, so the shorter one is not padded
  static function automatic string vpark_pick(bit choice, string chosen, string other);
    return choice ? chosen : other;
  endfunction

  static task automatic vpark_hold_r(tb_env env, int ports, bit held);
    for (int p = 0; p < ports; p++) begin
      eng_agent agent = env.port_agent(p);
      agent.hold_r = held;
    end
  endtask

  // One cycle, noting the cycle of the primary's B
  static task automatic vpark_step(tb_env env, eng_op op, inout longint b_time);
    env.wait_cycles(1);
    if (b_time < 0 && op.got_b) b_time = env.cycle - 1;
  endtask

  // ===========================================================================
  // Snoop at the GO of a tracker with merged reads
  // ===========================================================================
  // Port 0 misses with a read, a partial write or an atomic, and ports 1 and 2
  // read the line while the tracker waits for the host. GO and data come in
  // one cycle and SnpInv or SnpData follows 0 to 6 cycles later, so the snoop
  // parks on the tracker around the wake of its waiting request. Odd seeds
  // keep R ready. Even seeds hold R on the three ports, and port 0 first
  // leaves two hits in its return slots. A read is picked only while a slot
  // beside the reserve is free, so more hits would keep the primary from
  // being picked until R is released. The answer must come within 40 cycles
  // of the H2D Req, of the fill or of the primary's B when the snoop waits
  // for the write, and every read returns the model's data once R is free.
  static task automatic t_snoop_park_wake(tb_env env);
    int         seed = test_seed();
    bit         r_held = seed % 2 == 0;
    int         sets = int'(env.cfg.bank_sets);
    int         cases = 0;
    longint     worst = 0;
    line_addr_t resident[$];
    string      late[$];

    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = VparkLatency;
    env.cfg.order_mode    = 0;
    start_up(env);
    for (int k = 0; k < VparkHeldReads; k++) begin
      eng_op op;
      resident.push_back(line_at(env, k % 4, VparkResidentSet + k, VparkResidentTag + seed));
      env.read_line(0, resident[k], 1, op);
    end

    for (int kind = 0; kind < VparkKinds; kind++) begin
      for (int snoop = 0; snoop < 2; snoop++) begin
        for (int offset = 0; offset < VparkOffsets; offset++) begin
          int              index = (kind * 2 + snoop) * VparkOffsets + offset;
          int              amo_offset = 8 * (index % 8);
          line_addr_t      line = line_at(env, index % 4, (8 + index) % sets, VparkCaseTag + seed);
          h2d_snp_opcode_e snoop_op = ((snoop + seed / 2) % 2 == 0) ? SnpInv : SnpData;
          bit              owned = kind != VparkRead;
          d2h_req_opcode_e opcode = owned ? D2hRdOwn : D2hRdShared;
          mesi_e           granted = owned ? MesiM : MesiS;
          mesi_e           expect_final;
          longint          from = env.cycle;
          longint          start;
          longint          b_time = -1;
          longint          anchor;
          longint          latency;
          eng_op           held[$];
          eng_op           ops[$];
          eng_op           op;
          host_txn         t;
          pin_req          r;
          string           what;

          what = $sformatf("%s, %s %0d cycles after the GO, R %s", vpark_kind_name(kind),
                           snoop_op.name(), offset, vpark_pick(r_held, "held", "ready"));
          env.host.snoop_after_go        = 1;
          env.host.snoop_after_go_op     = snoop_op;
          env.host.snoop_after_go_states = owned ? 5'b01100 : 5'b00010;
          env.host.snoop_after_go_delay  = offset;
          env.host.snoop_after_go_txn    = null;

          // Return slots of port 0 taken by hits while R is held
          if (r_held) begin
            vpark_hold_r(env, 3, 1);
            foreach (resident[k]) begin
              op = env.ports[0].read_line(resident[k], 1, axi_id_t'('h30 + k));
              env.ports[0].push(op);
              held.push_back(op);
            end
            env.wait_cycles(30);
          end

          // Primary of port 0, then the reads that merge
          case (kind)
            VparkRead: op = env.ports[0].read_line(line, 1, 8'h05);
            VparkWrite:
            op = env.ports[0].write_bytes(line, tb_rand::line(),
                                          (mask_t'(tb_rand::next()) & 64'h00ff_ffff_ffff_ff00) |
                                          64'h0100, 1, 8'h06);
            default:
            op = env.ports[0].atomic(paddr_of(line) + PaddrWidth'(amo_offset),
                                     (index % 2 == 0) ? AtopSwap : 6'b100000, 3,
                                     {tb_rand::next(), tb_rand::next()}, '0, 8'h87);
          endcase
          env.ports[0].push(op);
          ops.push_back(op);
          while (first_req(
              env, line, from, opcode
          ) == null && env.cycle - from < longint'(VparkWaitLimit))
          vpark_step(env, ops[0], b_time);
          r = first_req(env, line, from, opcode);
          if (r == null) begin
            env.model.error($sformatf("line 0x%0h, %s: no %s sent", line, what, opcode.name()));
            vpark_hold_r(env, 3, 0);
            env.wait_quiet();
            continue;
          end
          repeat (VparkMergeDelay) vpark_step(env, ops[0], b_time);
          for (int p = 1; p <= 2; p++) begin
            op = env.port_agent(p).read_line(line, 1, axi_id_t'(p * 16 + 5));
            env.port_agent(p).push(op);
            ops.push_back(op);
          end

          // Snoop after the GO, and its answer
          start = env.cycle;
          while ((env.host.snoop_after_go_txn == null || !env.host.snoop_after_go_txn.got_rsp) &&
                 env.cycle - start < longint'(VparkWaitLimit))
          vpark_step(env, ops[0], b_time);
          t = env.host.snoop_after_go_txn;
          env.host.snoop_after_go = 0;
          if (t == null || !t.got_rsp) begin
            late.push_back($sformatf(
                           "line 0x%0h, %s: snoop %s within %0d cycles",
                           line,
                           what,
                           vpark_pick(
                               t == null, "never sent", "not answered"
                           ),
                           VparkWaitLimit
                           ));
            vpark_hold_r(env, 3, 0);
            env.wait_quiet();
            continue;
          end
          if (r.time_go < 0 || t.t_snoop - r.time_go != longint'(offset))
            env.model.error($sformatf(
                            "line 0x%0h, %s: snoop sent at %0d with the GO at %0d",
                            line,
                            what,
                            t.t_snoop,
                            r.time_go
                            ));
          env.model.snoop_final(snoop_op, granted, expect_final);
          expect_snoop(env, t, granted, expect_final, owned, what);

          // Reference: the H2D Req, the fill, and the primary's B when the
          // answer follows it
          anchor = t.t_snoop;
          if (r.time_done > anchor) anchor = r.time_done;
          if (owned && b_time > anchor && b_time <= t.t_rsp) anchor = b_time;
          latency = t.t_rsp - anchor;
          if (latency > worst) worst = latency;
          $display(
              "[%0d] %s: line 0x%0h cqid 0x%0h, %s: GO %0d, fill %0d, snoop %0d, primary B %0d, answer %0d, %0d cycles",
              env.cycle, env.test_name, line, r.req.cqid, what, r.time_go, r.time_done, t.t_snoop,
              b_time, t.t_rsp, latency);
          if (latency > longint'(VparkSnoopBound))
            late.push_back($sformatf(
                           "line 0x%0h, %s: H2D Req at %0d, reference %0d, answered at %0d, %0d cycles",
                           line,
                           what,
                           t.t_snoop,
                           anchor,
                           t.t_rsp,
                           latency
                           ));

          // R free again: every access answered with the model's data
          vpark_hold_r(env, 3, 0);
          foreach (held[k]) env.wait_op(held[k]);
          foreach (ops[k]) env.wait_op(ops[k]);
          foreach (held[k]) expect_resp(env, held[k], AxiRespOkay, what);
          foreach (ops[k]) expect_resp(env, ops[k], AxiRespOkay, what);
          env.wait_quiet();
          env.wait_cycles(10);
          cases++;
        end
      end
    end

    env.host.snoop_after_go       = 0;
    env.host.snoop_after_go_delay = 0;
    env.cfg.fixed_latency         = 0;
    foreach (late[i]) $display("  late snoop answer: %s", late[i]);
    if (late.size() > 0)
      env.model.error($sformatf(
                      "%0d of %0d snoops answered late or not at all, bound %0d, worst %0d",
                      late.size(),
                      VparkKinds * 2 * VparkOffsets,
                      VparkSnoopBound,
                      worst
                      ));
    if (cases != VparkKinds * 2 * VparkOffsets)
      env.model.error($sformatf("only %0d of %0d cases ran", cases, VparkKinds * 2 * VparkOffsets));
    env.measure("snoop_park_wake", real'(worst));
    $display("%s: R %s, %0d cases, worst snoop answer %0d cycles, %0d merges", env.test_name,
             vpark_pick(r_held, "held", "ready"), cases, worst, env.model.merges);
    env.finish();
  endtask

  // ===========================================================================
  // Crowded set of writes with B held
  // ===========================================================================
  // Partial and full-line writes, and some reads, of one set with more lines
  // than its allowed ways. Ports meet on lines so that requests merge, and
  // the host snoops at random and after GOs. B is held at random, for long
  // stretches on some ports. Each port keeps at most one write open, so the
  // first cycle of its BVALID marks the write done in the cache whatever
  // BREADY does. A snoop is measured from its H2D Req, from the line's fill
  // when that came later, and from the end of a write of the line formed
  // before that point and done before the answer.
  static function automatic bit vpark_write_open(int port);
    foreach (vfill_open[i])
    if (vfill_open[i].port == port && vfill_open[i].is_write && !vfill_open[i].done) return 1;
    return 0;
  endfunction

  static function automatic eng_op vpark_make(tb_env env, int port, line_addr_t line, bit write);
    eng_agent agent = env.ports[port];
    eng_op    op;
    if (!write) return agent.read_line(line, 1, vfill_id(env, port, 0));
    if (tb_rand::chance(70))
      op = agent.write_bytes(
          line, tb_rand::line(), vfill_partial_mask(), 1, vfill_id(env, port, 0)
      );
    else op = agent.write_bytes(line, tb_rand::line(), '1, 1, vfill_id(env, port, 0));
    vpark_writes.push_back(op);
    vpark_valid.push_back(-1);
    vpark_port_write[port] = vpark_writes.size() - 1;
    return op;
  endfunction

  static function automatic void vpark_issue(tb_env env, int port, int limit);
    line_addr_t line = vfill_pool[tb_rand::below(vfill_pool.size())];
    int         followers = tb_rand::chance(60) ? int'(tb_rand::range(1, 2)) : 0;
    int         delay = 0;
    bit         write = !vpark_write_open(port) && tb_rand::chance(75);
    eng_op      op;
    if (vfill_port_on_line(port, line)) return;
    op = vpark_make(env, port, line, write);
    env.ports[port].push(op);
    vfill_track(op, 1);
    for (int k = 0; k < followers; k++) begin
      int other = int'(tb_rand::below(env.ports.size()));
      if (other == port || vfill_port_on_line(other, line) || vfill_main_open[other] >= limit)
        continue;
      write = !vpark_write_open(other) && tb_rand::chance(50);
      op = vpark_make(env, other, line, write);
      env.ports[other].push(op);
      delay += int'(tb_rand::range(0, 6));
      op.delay = delay;
      vfill_track(op, 1);
    end
  endfunction

  static task automatic vpark_traffic(tb_env env, int limit);
    while (vfill_on) begin
      vfill_retire();
      foreach (env.ports[p])
      if (vfill_main_open[p] < limit && tb_rand::chance(VparkTrafficPct))
        vpark_issue(env, p, limit);
      env.wait_cycles(1);
    end
  endtask

  // B held for 10 to 120 cycles, or 300 to 1500 in three holds of ten
  static task automatic vpark_b_stalls(tb_env env);
    int left[MaxPorts];
    foreach (left[p]) left[p] = int'(tb_rand::range(0, 200));
    while (vfill_on) begin
      foreach (env.ports[p]) begin
        if (left[p] > 0) begin
          left[p]--;
        end else if (env.ports[p].hold_b) begin
          env.ports[p].hold_b = 0;
          left[p] = int'(tb_rand::range(20, 400));
        end else begin
          env.ports[p].hold_b = 1;
          left[p] = tb_rand::chance(30) ? int'(tb_rand::range(300, 1500)) :
              int'(tb_rand::range(10, 120));
        end
      end
      env.wait_cycles(1);
    end
    foreach (env.ports[p]) env.ports[p].hold_b = 0;
  endtask

  // First BVALID of each port's open write, sampled in the middle of the cycle
  static task automatic vpark_b_monitor(tb_env env);
    while (vfill_watch) begin
      @(negedge env.hvif.clk);
      foreach (env.ports[p]) begin
        int i = vpark_port_write[p];
        if (env.ports[p].vif.bvalid !== 1'b1 || i < 0) continue;
        if (vpark_valid[i] < 0 && vpark_writes[i].t_addr > 0 && !vpark_writes[i].done)
          vpark_valid[i] = env.cycle;
      end
    end
  endtask

  // Each answered snoop against the bound
  static function automatic void vpark_judge(tb_env env, host_txn t);
    line_addr_t line = t.addr;
    longint     anchor = t.t_snoop;
    longint     fill = env.model.get_dev(line).last_fill;
    longint     point;
    bit         held_b = 0;
    string      what;
    if (fill > anchor) anchor = fill;
    point = anchor;
    foreach (vpark_writes[i]) begin
      eng_op op = vpark_writes[i];
      if (line_of(op.aw.addr) != line || op.t_addr <= 0 || op.t_addr > point) continue;
      if (vpark_valid[i] <= anchor || vpark_valid[i] > t.t_rsp) continue;
      anchor = vpark_valid[i];
      held_b = !op.done || op.t_end > vpark_valid[i];
    end
    if (held_b) vpark_held_answers++;
    if (t.t_rsp - anchor > vpark_worst) vpark_worst = t.t_rsp - anchor;
    if (t.t_rsp - anchor <= longint'(VparkSnoopBound)) return;
    what = $sformatf(
        "%s line 0x%0h, H2D Req at %0d, fill %0d, reference %0d, answered at %0d, %0d cycles",
        t.snp_op.name(),
        line,
        t.t_snoop,
        fill,
        anchor,
        t.t_rsp,
        t.t_rsp - anchor
    );
    vpark_late.push_back(what);
    $display("[%0d] %s: late snoop: %s", env.cycle, env.test_name, what);
  endfunction

  static task automatic vpark_snoop_monitor(tb_env env);
    bit done[$];
    while (vfill_watch) begin
      while (done.size() < vfill_snoops.size()) done.push_back(0);
      foreach (vfill_snoops[i])
      if (!done[i] && vfill_snoops[i].got_rsp && vfill_snoops[i].t_snoop > 0) begin
        vpark_judge(env, vfill_snoops[i]);
        done[i] = 1;
        vpark_judged++;
      end
      env.wait_cycles(1);
    end
  endtask

  // The seed chooses the allowed ways (1, 2 or 8 for seeds 1, 2 and 3, and so
  // on) and the host, at a fixed 17 to 30 cycles for seeds 1 to 3 modulo 6
  // and at 5 to 60 cycles otherwise. +CYCLES sets the traffic cycles.
  static task automatic t_fill_set_b_held(tb_env env);
    int     seed = test_seed();
    int     variant = (seed - 1) % 6;
    int     ways = (variant % 3 == 0) ? 1 : (variant % 3 == 1 ? 2 : int'(NumWays));
    bit     fixed = variant < 3;
    int     ports = env.ports.size();
    int     bank = seed % int'(NumBanks);
    int     set = (11 + 5 * seed) % int'(env.cfg.bank_sets);
    int     pool = 2 * ways + 2;
    int     limit = fill_ceil(pool, ports) + 1;
    int     cycles = VparkCycles;
    int     writes_done = 0;
    int     held_writes = 0;
    string  what;

    void'($value$plusargs("CYCLES=%d", cycles));
    if (limit < 2) limit = 2;
    what = $sformatf(
        "%0d of %0d ways, %0d lines of bank %0d set %0d, host %s",
        ways,
        NumWays,
        pool,
        bank,
        set,
        fixed ? $sformatf(
            "at %0d cycles", 17 + seed % 14
        ) : "at 5 to 60 cycles"
    );
    $display("%s: %s, %0d accesses of the set open per port", env.test_name, what, limit);

    env.cfg.valid_gap_max    = 2;
    env.cfg.ready_pct        = 100;
    env.cfg.d2h_init_credits = 64;
    env.cfg.fixed_latency    = fixed;
    env.cfg.fixed_lat        = 17 + seed % 14;
    env.cfg.lat_min          = 5;
    env.cfg.lat_max          = 60;
    env.watchdog_limit       = longint'(cycles) * 4 + 100000;
    start_up(env);
    env.set_way_mask(0, vfill_mask(ways));
    env.wait_cycles(4);

    vfill_pool.delete();
    for (int k = 0; k < pool; k++) vfill_pool.push_back(line_at(env, bank, set, VparkBlockTag + k));
    for (int p = 0; p < ports; p++) begin
      vfill_main_open[p]  = 0;
      vpark_port_write[p] = -1;
    end

    vfill_on     = 1;
    vfill_shared = 1;
    vfill_watch  = 1;
    fork
      vpark_traffic(env, limit);
      vpark_b_stalls(env);
      vpark_b_monitor(env);
      vpark_snoop_monitor(env);
      vfill_snoop_loop(env);
    join_none
    env.wait_cycles(cycles);

    // Everything answered once the generators stop
    vfill_on = 0;
    env.wait_cycles(2);
    foreach (env.ports[p]) env.ports[p].hold_b = 0;
    env.wait_quiet();
    env.wait_cycles(2);
    vfill_watch = 0;
    env.wait_cycles(2);
    vfill_retire();
    if (vfill_open.size() > 0)
      env.model.error($sformatf("%0d accesses open after the traffic drained", vfill_open.size()));

    // Every line of the set read back against the model
    foreach (vfill_pool[k]) begin
      eng_op op;
      env.read_line(k % ports, vfill_pool[k], 1, op);
      expect_resp(env, op, AxiRespOkay, "read back after the traffic");
    end

    // Results
    vfill_check_responses(env);
    foreach (vpark_writes[i]) begin
      if (!vpark_writes[i].done) continue;
      writes_done++;
      if (vpark_valid[i] >= 0 && vpark_writes[i].t_end > vpark_valid[i]) held_writes++;
    end
    $display(
        "%s: %s; %0d accesses, %0d writes (%0d with B held), %0d snoops answered (after a GO %0d %0d %0d %0d %0d), %0d after a write whose B was held, worst snoop answer %0d cycles, %0d merges",
        env.test_name, what, vfill_done.size(), writes_done, held_writes, vpark_judged,
        vfill_after_go[0], vfill_after_go[1], vfill_after_go[2], vfill_after_go[3],
        vfill_after_go[4], vpark_held_answers, vpark_worst, env.model.merges);
    foreach (vpark_late[i]) $display("  late snoop answer: %s", vpark_late[i]);
    if (vpark_late.size() > 0)
      env.model.error($sformatf(
                      "%0d snoops answered after more than %0d cycles, worst %0d",
                      vpark_late.size(),
                      VparkSnoopBound,
                      vpark_worst
                      ));
    if (writes_done < VparkWritesMin)
      env.model.error(
          $sformatf(
          "only %0d writes of the set done, at least %0d expected", writes_done, VparkWritesMin));
    if (held_writes < VparkHeldMin)
      env.model.error(
          $sformatf(
          "only %0d writes had their B held, at least %0d expected", held_writes, VparkHeldMin));
    if (vpark_judged < VparkSnoopsMin)
      env.model.error(
          $sformatf("only %0d snoops answered, at least %0d expected", vpark_judged, VparkSnoopsMin
          ));
    if (env.model.merges == 0) env.model.error("no request merged into a tracker");
    env.measure("fill_set_b_held_snoop", real'(vpark_worst));
    env.set_way_mask(0, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Atomic with R held while its line is evicted and snooped
  // ===========================================================================
  // Partition 0 allocates in way 0 only. Port 1 writes bytes 0 to 15 of line
  // A and holds B, so the model has two values for them. Port 0 then sends an
  // atomic on bytes 8 to 15 and holds R, and the model learns its old value
  // only from R. Port 2 misses on another line of the set, which evicts A as
  // a DirtyEvict holding the atomic's result. Even rounds snoop A after the
  // pull, odd rounds snoop the eviction entry before its GO, so the entry's
  // data is forwarded and the pull is stale. The pulled and forwarded lines
  // are judged when R brings the old value, and A is read back at the end.
  static task automatic t_atomic_r_held_evict(tb_env env);
    int       seed = test_seed();
    eng_agent atomics = env.port_agent(0);
    eng_agent writer = env.port_agent(1);
    longint   worst = 0;

    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    start_up(env);
    env.set_way_mask(0, 8'h01);

    for (int round = 0; round < VparkEvictRounds; round++) begin
      bit              entry = round % 2 == 1;
      int              bank = round % 4;
      int              set = 20 + round;
      line_addr_t      line = line_at(env, bank, set, VparkEvictTag + seed);
      line_addr_t      other = line_at(env, bank, set, VparkEvictTag + 32 + seed);
      h2d_snp_opcode_e snoop_op = ((round / 2 + seed) % 2 == 0) ? SnpData : SnpInv;
      logic      [5:0] atop = (round % 3 == 0) ? AtopSwap : {2'b10, 1'b0, 3'(round % 8)};
      longint          from = env.cycle;
      longint          start;
      mesi_e           expect_final;
      eng_op           write;
      eng_op           atomic;
      eng_op           miss;
      eng_op           back;
      pin_req          own;
      pin_req          evict;
      host_txn         t;
      string           what;

      what = $sformatf("round %0d, %s, %s %s", round,
                       vpark_pick(entry, "snoop before the eviction's GO", "snoop after the pull"),
                       snoop_op.name(), vpark_pick(atop == AtopSwap, "swap", "atomic load"));

      // Write of port 1 performed and its B held
      writer.hold_b = 1;
      write = writer.write_bytes(line, tb_rand::line(), 64'hffff, 1, axi_id_t'('h50 + round));
      writer.push(write);
      wait_req(env, line, from, D2hRdOwn);
      own = first_req(env, line, from, D2hRdOwn);
      start = env.cycle;
      while (own.time_done < 0 && env.cycle - start < longint'(VparkWaitLimit)) env.wait_cycles(1);
      env.wait_cycles(40);

      // Atomic of port 0 with R held, done in the cache
      atomics.hold_r = 1;
      atomic = atomics.atomic(paddr_of(line) + 52'h8, atop, 3, {tb_rand::next(), tb_rand::next()},
                              '0, axi_id_t'('h90 + round));
      atomics.push(atomic);
      start = env.cycle;
      while (!atomic.got_b && env.cycle - start < longint'(VparkWaitLimit)) env.wait_cycles(1);
      if (!atomic.amo_from_r)
        env.model.tb_error(
            $sformatf("%s: the atomic's old value was known at issue, so R decides nothing", what));
      if (!atomic.got_b)
        env.model.error($sformatf("%s: no B for the atomic in %0d cycles", what, VparkWaitLimit));
      env.wait_cycles(10);

      // Miss that evicts the line
      env.host.hold_evict_cycles = entry ? VparkEvictHold : 0;
      miss = env.port_agent(2).read_line(other, 1, axi_id_t'('h25));
      env.port_agent(2).push(miss);
      wait_req(env, line, from, D2hDirtyEvict);
      evict = first_req(env, line, from, D2hDirtyEvict);
      env.host.hold_evict_cycles = 0;

      // Snoop of the entry before its GO, or of the line after the pull
      if (!entry) begin
        start = env.cycle;
        while (evict.time_done < 0 && env.cycle - start < longint'(VparkWaitLimit))
        env.wait_cycles(1);
        if (!evict.pull_data_seen)
          env.model.error($sformatf("%s: the DirtyEvict was never pulled", what));
      end
      t = env.host.snoop_now(line, snoop_op);
      if (entry) begin
        env.model.snoop_final(snoop_op, MesiM, expect_final);
        expect_snoop(env, t, MesiM, expect_final, 1, what);
      end else begin
        expect_snoop(env, t, MesiI, MesiI, 0, what);
      end
      if (t.t_rsp - t.t_snoop > worst) worst = t.t_rsp - t.t_snoop;
      if (t.t_rsp - t.t_snoop > longint'(VparkSnoopBound))
        env.model.error($sformatf(
                        "%s: snoop answered %0d cycles after its H2D Req, bound %0d",
                        what,
                        t.t_rsp - t.t_snoop,
                        VparkSnoopBound
                        ));
      start = env.cycle;
      while (evict.time_done < 0 && env.cycle - start < longint'(VparkWaitLimit))
      env.wait_cycles(1);
      if (evict.time_done < 0) env.model.error($sformatf("%s: the DirtyEvict never ended", what));
      else if (entry && !evict.pull_stale)
        env.model.error($sformatf("%s: pull after a forwarding snoop not marked stale", what));
      $display(
          "[%0d] %s: line 0x%0h, %s: atomic B %0s, DirtyEvict at %0d done %0d, snoop %0d answered %0d",
          env.cycle, env.test_name, line, what, vpark_pick(atomic.got_b, "in", "held"),
          evict.time_sent, evict.time_done, t.t_snoop, t.t_rsp);

      // R and B released, then the line read back from the host
      env.wait_cycles(20);
      atomics.hold_r = 0;
      writer.hold_b  = 0;
      env.wait_op(atomic);
      env.wait_op(write);
      env.wait_op(miss);
      expect_resp(env, atomic, AxiRespOkay, what);
      expect_resp(env, write, AxiRespOkay, what);
      expect_resp(env, miss, AxiRespOkay, what);
      env.wait_quiet();
      env.read_line(3, line, 1, back);
      expect_resp(env, back, AxiRespOkay, what);
      env.wait_quiet();
    end

    env.measure("atomic_r_held_evict_snoop", real'(worst));
    env.set_way_mask(0, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_vpark_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "snoop_park_wake":     t_snoop_park_wake(env);
      "fill_set_b_held":     t_fill_set_b_held(env);
      "atomic_r_held_evict": t_atomic_r_held_evict(env);
      default:               found = 0;
    endcase
  endtask
