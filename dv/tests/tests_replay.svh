// -----------------------------------------------------------------------------
// tests_replay.svh : replays behind held credits and parked snoops
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int ReplayRounds = 10;
  localparam int ReplayPorts = 5;
  localparam int ReplayHoldCycles = 600;
  localparam int ReplayLongHold = 2400;
  localparam int ReplaySnoops = 12;
  localparam int ReplayHostLatency = 60;
  localparam int ReplayMergeCycles = 40;
  localparam int ReplayHangCycles = 4000;
  localparam int ReplayOpCycles = 8000;
  localparam int ReplayMemberReads = 2;

  localparam int LateParkDelays = 12;
  localparam int LateParkKinds = 3;
  localparam int LateParkLatency = 30;
  localparam int LateParkDataDelay = 4;
  localparam int LateParkWeight = 16;
  localparam int LateParkLines = 4;
  localparam int LateParkWarmup = 400;
  localparam int LateParkWait = 4000;
  localparam int LateParkHold = 200;
  localparam int LateParkBound = 40;
  localparam int LateParkBank = 1;

  // Tracker kinds: primary access and the access of port 0 merged into it
  localparam int ReplayRead = 0;
  localparam int ReplayPartial = 1;
  localparam int ReplayFull = 2;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  static function automatic mask_t replay_mask();
    return (mask_t'(tb_rand::next()) | 64'h2) & ~64'h1;
  endfunction

  static function automatic eng_op replay_access(tb_env env, int port, line_addr_t line, int kind,
                                                 axi_id_t id);
    eng_agent agent = env.ports[port];
    eng_op    op;
    case (kind)
      ReplayRead:    op = agent.read_line(line, 1, id);
      ReplayPartial: op = agent.write_bytes(line, tb_rand::line(), replay_mask(), 1, id);
      default:       op = agent.write_bytes(line, tb_rand::line(), '1, 1, id);
    endcase
    agent.push(op);
    return op;
  endfunction

  static function automatic d2h_req_opcode_e replay_opcode(int kind);
    case (kind)
      ReplayRead:    return D2hRdShared;
      ReplayPartial: return D2hRdOwn;
      default:       return D2hRdOwnNoData;
    endcase
  endfunction

  static function automatic string replay_kind_name(int kind);
    case (kind)
      ReplayRead:    return "read";
      ReplayPartial: return "partial write";
      default:       return "full-line write";
    endcase
  endfunction

  // Credits of the partition: 0 pool only, 1 reserve only, 2 reserve and
  // pool, 3 reserve and a pool cut short by another partition's reserve, which
  // partition 0 shares
  static task automatic replay_credits(tb_env env, int part, int other, int mode, int credits,
                                       output string text);
    int trackers = int'(env.cfg.num_trackers);
    int reserve;
    env.set_trackers(other, 0, trackers);
    case (mode)
      0: begin
        env.set_trackers(part, 0, credits);
        text = $sformatf("pool cap %0d", credits);
      end
      1: begin
        env.set_trackers(part, credits, 0);
        text = $sformatf("reserve %0d", credits);
      end
      2: begin
        reserve = 1 + int'(tb_rand::below(credits - 1));
        env.set_trackers(part, reserve, credits - reserve);
        text = $sformatf("reserve %0d, pool cap %0d", reserve, credits - reserve);
      end
      default: begin
        env.set_trackers(other, trackers - credits, trackers);
        env.set_trackers(part, 1, trackers);
        text = $sformatf("reserve 1, pool of %0d left by partition %0d", credits - 1, other);
      end
    endcase
  endtask

  // ===========================================================================
  // Credits held for one port's replays
  // ===========================================================================
  // Every tracker credit of one partition is held by a tracker that waits for
  // a replay of port 0, a read or write merged into another port's miss or
  // port 0's own miss, while port 0 queues new misses that need a credit. The
  // replays take no credit, so they must pass those misses and free the
  // trackers, or the partition never gets a credit back.
  static task automatic t_credit_replay_deadlock(tb_env env);
    string variants[5] = '{
        "last credit to port 0",
        "last credit raced",
        "other ports queued",
        "last credit held by the host",
        "other credits held by the host"
    };
    int    sets = int'(env.cfg.bank_sets);
    int    part = part_of(env, 3);
    int    other = part_of(env, 5);
    int    next_id = 0;
    if (env.cfg.num_ports < ReplayPorts || env.cfg.num_partitions < 2) begin
      env.model.error("credit_replay_deadlock needs five ports and two partitions");
      env.finish();
    end
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.lat_min       = ReplayHostLatency;
    env.cfg.lat_max       = ReplayHostLatency;
    env.hang_limit        = longint'(ReplayHangCycles);
    start_up(env);
    for (int p = 0; p < ReplayPorts; p++) env.set_port_part(p, part);

    for (int round = 0; round < ReplayRounds; round++) begin
      int         credits = 3 + int'(tb_rand::below(3));
      int         variant = round % 5;
      int         news = 2 + int'(tb_rand::below(3));
      int         member_reads = 0;
      string      setup;
      longint     from;
      longint     race;
      longint     last_go = -1;
      longint     earliest_go = Never;
      longint     worst_replay = 0;
      line_addr_t lines[$];
      line_addr_t racers[$];
      eng_op      members[$];
      eng_op      ops[$];

      env.wait_quiet();
      replay_credits(env, part, other, variant == 3 ? 3 : (round + round / 4) % 4, credits, setup);
      env.host.hold_own_cycles    = ReplayHoldCycles;
      env.host.hold_shared_cycles = ReplayHoldCycles;
      from = env.cycle;

      // Trackers of ports 1 to 4, each with a member of port 0
      for (int k = 0; k < (variant == 4 ? 0 : credits - 1); k++) begin
        line_addr_t line = line_at(env, k % 4, (8 + k) % sets, 2100 + round);
        int         owner = 1 + k % (ReplayPorts - 1);
        int         primary_kind = int'(tb_rand::below(3));
        int         member_kind = primary_kind == ReplayRead ? ReplayRead : int'(tb_rand::below(2));
        if (member_kind == ReplayRead && member_reads >= ReplayMemberReads) begin
          primary_kind = ReplayPartial;
          member_kind  = ReplayPartial;
        end
        if (member_kind == ReplayRead) member_reads++;
        ops.push_back(replay_access(env, owner, line, primary_kind, axi_id_t'(owner * 16 + k)));
        wait_req(env, line, from, replay_opcode(primary_kind));
        members.push_back(replay_access(env, 0, line, member_kind, axi_id_t'('h40 + next_id)));
        next_id = (next_id + 1) % 64;
        ops.push_back(members[$]);
        lines.push_back(line);
        env.wait_cycles(ReplayMergeCycles);
      end

      // Last credit, then new misses of port 0
      race = env.cycle;
      if (variant == 4) begin
        line_addr_t line = line_at(env, 2, 16 % sets, 2100 + round);
        members.push_back(replay_access(env, 0, line, ReplayPartial, axi_id_t'('h3e)));
        ops.push_back(members[$]);
        lines.push_back(line);
        wait_req(env, line, from, D2hRdOwn);
      end
      if (variant >= 3) begin
        env.host.hold_shared_cycles = ReplayLongHold;
        for (int n = 0; n < ReplaySnoops; n++)
        void'(env.host.snoop_now(line_at(env, 1, (48 + n) % sets, 2200 + round), SnpInv));
        env.wait_cycles(int'(tb_rand::below(4)));
        race = env.cycle;
        for (int n = 0; n < news + 1; n++) begin
          line_addr_t line = line_at(env, n < 2 ? 1 : 2, (24 + n) % sets, 2100 + round);
          racers.push_back(line);
          ops.push_back(replay_access(env, 0, line, ReplayRead, axi_id_t'('h40 + next_id)));
          next_id = (next_id + 1) % 64;
        end
        // the ports above also race for the pool, from partition 0
        for (int p = 1; p < int'(env.cfg.num_ports); p++) begin
          line_addr_t line = line_at(env, p % 2 == 0 ? 0 : 3, (40 + p) % sets, 2100 + round);
          racers.push_back(line);
          ops.push_back(replay_access(env, p, line, ReplayRead, axi_id_t'(p * 16 + 15)));
        end
      end else begin
        line_addr_t last = line_at(env, (credits - 1) % 4, (8 + credits - 1) % sets, 2100 + round);
        int         kind = tb_rand::chance(50) ? ReplayRead : ReplayPartial;
        if (variant == 1) begin
          ops.push_back(replay_access(
                        env, 1 + round % (ReplayPorts - 1), last, kind, axi_id_t'('h3f)));
        end else begin
          members.push_back(replay_access(env, 0, last, kind, axi_id_t'('h40 + next_id)));
          next_id = (next_id + 1) % 64;
          ops.push_back(members[$]);
          wait_req(env, last, from, replay_opcode(kind));
        end
        for (int n = 0; n < news; n++) begin
          line_addr_t line = line_at(env, n % 4, (24 + n) % sets, 2100 + round);
          ops.push_back(
              replay_access(
              env, 0, line, n % 2 == 0 ? ReplayRead : ReplayPartial, axi_id_t'('h40 + next_id)));
          next_id = (next_id + 1) % 64;
        end
        if (variant == 2)
          for (int p = 1; p < ReplayPorts; p++)
          ops.push_back(replay_access(
                        env,
                        p,
                        line_at(
                            env, p % 4, (40 + p) % sets, 2100 + round
                        ),
                        ReplayRead,
                        axi_id_t'(p * 16 + 15)
                        ));
      end
      env.wait_cycles(ReplayMergeCycles);
      env.host.hold_own_cycles    = 0;
      env.host.hold_shared_cycles = 0;

      // Every access completes and each merged write shares its line's request
      foreach (ops[i]) env.wait_op(ops[i], ReplayOpCycles);
      foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "access beside held credits");
      foreach (lines[k]) begin
        pin_req r = first_req(env, lines[k], from, D2hRdShared);
        if (r == null) r = first_req(env, lines[k], from, D2hRdOwn);
        if (r == null) r = first_req(env, lines[k], from, D2hRdOwnNoData);
        if (r != null && r.time_go >= 0) begin
          if (r.time_go < earliest_go) earliest_go = r.time_go;
          if (members[k].t_end - r.time_go > worst_replay)
            worst_replay = members[k].t_end - r.time_go;
        end
        if (members[k].is_write && reqs_any(env, lines[k], from) != 1)
          env.model.error($sformatf(
                          "round %0d: %0d requests for line 0x%0h with a merged write of port 0",
                          round,
                          reqs_any(
                              env, lines[k], from
                          ),
                          lines[k]
                          ));
      end
      // A merged member completes while every credit is held, so before the
      // GO of the request that took the last credit in the race
      foreach (env.model.req_history[i]) begin
        pin_req r = env.model.req_history[i];
        if (variant < 3 || r.time_sent < race || last_go >= 0) continue;
        foreach (racers[n]) if (r.req.addr == racers[n]) last_go = r.time_go;
      end
      if (last_go >= 0)
        foreach (lines[k])
        if (members[k].t_end >= last_go)
          env.model.error($sformatf(
                          "round %0d: %s done at %0d, after the GO at %0d of the request holding the last credit",
                          round,
                          members[k].name(),
                          members[k].t_end,
                          last_go
                          ));
      $display(
          "[%0d] %s: round %0d, %s, %0d credits (%s), %0d new misses, first GO %0d, member done %0d cycles after its GO at worst",
          env.cycle, env.test_name, round, variants[variant], credits, setup, news, earliest_go,
          worst_replay);
    end

    env.set_trackers(part, 0, int'(env.cfg.num_trackers));
    env.set_trackers(other, 0, int'(env.cfg.num_trackers));
    for (int p = 0; p < ReplayPorts; p++) env.set_port_part(p, 0);
    $display("%s: %0d merges", env.test_name, env.model.merges);
    env.finish();
  endtask


  // ===========================================================================
  // Snoop parked after the wake of a write or atomic replay
  // ===========================================================================
  static bit late_park_streaming;

  // Every other port keeps its write queue full of full-line write hits on
  // lines of its own in one bank. They need no return slot and reserve no way
  // group, so those ports are ready in the bank in every cycle.
  static task automatic late_park_stream(tb_env env);
    late_park_streaming = 1;
    fork
      begin
        int next[MaxPorts];
        while (late_park_streaming) begin
          for (int p = 1; p < int'(env.cfg.num_ports); p++)
          if (env.ports[p].writes_open() < int'(env.cfg.max_writes)) begin
            env.ports[p].push(env.ports[p].write_bytes(
                              line_at(
                                  env, LateParkBank, LateParkLines * p + next[p], 3000
                              ),
                              tb_rand::line(),
                              '1,
                              1,
                              axi_id_t'(p * 16 + next[p])
                              ));
            next[p] = (next[p] + 1) % LateParkLines;
          end
          env.wait_cycles(1);
        end
      end
    join_none
  endtask

  // Port 0 sends a partial write, an atomic or a full-line write that misses
  // in bank 1, with R and B held and other reads of its own queued before and
  // after it. The other ports stream write hits into bank 1 at weight 16
  // against port 0's weight 1, so a replay that is not urgent waits there for
  // a reload of the deficit counters. The host answers GO-E after 30 cycles,
  // the data of an RdOwn 4 cycles later, and a snoop 0 to 11 cycles after the
  // GO, so the snoop parks on the tracker before its F2, after it or while
  // the replay waits. For the RdOwnNoData of a full-line write, a delay of 1
  // parks it in the cycle in which the wake reaches the port. Every snoop
  // must be answered within 40 cycles of its H2D Req or of the data it waits
  // for.
  static task automatic t_snoop_park_after_wake(tb_env env);
    h2d_snp_opcode_e snoop_ops[3] = '{SnpInv, SnpData, SnpCur};
    logic      [7:0] weights  [8];
    eng_agent        agent = env.port_agent(0);
    int              seed = test_seed();
    int              sets = int'(env.cfg.bank_sets);
    longint          worst = 0;
    int              late = 0;
    if (env.cfg.num_ports < 2) begin
      env.model.error("snoop_park_after_wake needs two ports");
      env.finish();
    end
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = LateParkLatency;
    env.host.hold_own_data_cycles = LateParkDataDelay;
    start_up(env);
    for (int p = 0; p < 8; p++) weights[p] = (p == 0) ? 8'd1 : 8'(LateParkWeight);
    env.set_weights(weights);

    late_park_stream(env);
    env.wait_cycles(LateParkWarmup);

    for (int round = 0; round < LateParkKinds * LateParkDelays; round++) begin
      int              kind = round % LateParkKinds;
      int              delay = round / LateParkKinds;
      int              tag = 3100 + seed * 64 + round;
      int              offset = 8 * (round % 8);
      line_addr_t      target = line_at(env, LateParkBank, (40 + round) % sets, tag);
      d2h_req_opcode_e opcode = (kind == 2) ? D2hRdOwnNoData : D2hRdOwn;
      h2d_snp_opcode_e snoop_op = snoop_ops[(round / LateParkKinds + seed) % 3];
      int              history = env.model.req_history.size();
      longint          from = env.cycle;
      eng_op           ops[$];
      eng_op           access;
      host_txn         t;
      pin_req          own;
      longint          fill;
      longint          answer;

      env.host.snoop_after_go        = 1;
      env.host.snoop_after_go_op     = snoop_op;
      env.host.snoop_after_go_states = 5'b01100;
      env.host.snoop_after_go_delay  = delay;
      env.host.snoop_after_go_txn    = null;
      agent.hold_r                   = 1;
      agent.hold_b                   = 1;

      // Reads of other banks ahead, the access, then reads of the same bank
      for (int k = 0; k < 2; k++) begin
        ops.push_back(agent.read_line(
                      line_at(env, 2 + k, (20 + round) % sets, tag), 1, axi_id_t'('h20 + k)));
        agent.push(ops[$]);
      end
      case (kind)
        0:
        access = agent.write_bytes(target, tb_rand::line(), mask_t'(64'hff) << offset, 1,
                                   axi_id_t'('h30));
        2: access = agent.write_bytes(target, tb_rand::line(), '1, 1, axi_id_t'('h30));
        default:
        access = agent.atomic(
            paddr_of(target) + PaddrWidth'(offset),
            (round % 2 == 0) ? AtopSwap : 6'b100000,
            3,
            {tb_rand::next(), tb_rand::next()},
            {tb_rand::next(), tb_rand::next()},
            axi_id_t'('h30)
        );
      endcase
      agent.push(access);
      ops.push_back(access);
      for (int k = 0; k < 2; k++) begin
        ops.push_back(
            agent.read_line(
            line_at(env, LateParkBank, (24 + round) % sets, tag + 1 + k), 1, axi_id_t'('h40 + k)));
        agent.push(ops[$]);
      end

      // The GO, the snoop after it and its answer while R and B stay held
      while ((env.host.snoop_after_go_txn == null || env.host.snoop_after_go_txn.t_snoop == 0) &&
             env.cycle - from < longint'(LateParkWait))
      env.wait_cycles(1);
      t = env.host.snoop_after_go_txn;
      env.host.snoop_after_go = 0;
      own = first_req_from(env, target, opcode, history);
      if (t == null || own == null || t.t_snoop == 0 || t.addr != target) begin
        env.model.error($sformatf("round %0d: no snoop of line 0x%0h after its GO", round, target));
        agent.hold_r = 0;
        agent.hold_b = 0;
        foreach (ops[i]) env.wait_op(ops[i]);
        continue;
      end
      while (!t.got_rsp && env.cycle - t.t_snoop < longint'(LateParkHold)) env.wait_cycles(1);
      fill   = (own.time_done > t.t_snoop) ? own.time_done : t.t_snoop;
      answer = t.got_rsp ? t.t_rsp - fill : env.cycle - fill;
      if (!t.got_rsp || answer > longint'(LateParkBound)) begin
        late++;
        env.model.error($sformatf(
                        "round %0d: %s %s line 0x%0h %0d cycles after the GO, %s %0d cycles after the H2D Req at %0d, bound %0d",
                        round,
                        access.name(),
                        snoop_op.name(),
                        target,
                        delay,
                        t.got_rsp ? "answered" : "unanswered",
                        answer,
                        fill,
                        LateParkBound
                        ));
      end
      if (answer > worst) worst = answer;
      $display(
          "[%0d] %s: round %0d %s, %s sent %0d, %s %0d cycles after the GO at %0d, answered after %0d",
          env.cycle, env.test_name, round, access.name(), opcode.name(), own.time_sent,
          snoop_op.name(), delay, own.time_go, answer);

      // R and B released: every access of port 0 completes
      while (env.cycle - fill < longint'(LateParkHold)) env.wait_cycles(1);
      agent.hold_r = 0;
      agent.hold_b = 0;
      foreach (ops[i]) begin
        env.wait_op(ops[i]);
        expect_resp(env, ops[i], AxiRespOkay, "access of port 0 beside the snoop");
      end
      env.wait_txn(t);
    end

    late_park_streaming = 0;
    env.wait_quiet();
    env.host.hold_own_data_cycles = 0;
    env.cfg.fixed_latency = 0;
    for (int p = 0; p < 8; p++) weights[p] = 8'd1;
    env.set_weights(weights);
    $display("snoop_park_after_wake: worst answer %0d cycles, %0d beyond %0d", worst, late,
             LateParkBound);
    env.measure("snoop_park_after_wake", real'(worst));
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_replay_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "credit_replay_deadlock": t_credit_replay_deadlock(env);
      "snoop_park_after_wake":  t_snoop_park_after_wake(env);
      default:                  found = 0;
    endcase
  endtask
