// -----------------------------------------------------------------------------
// tests_vadv.svh : access storm on crowded sets with held channels
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int StormCycles = 9000;
  localparam int StormTag = 8100;
  localparam int StormTagsPerSet = 14;
  localparam int StormOpenMax = 5;
  localparam int StormStuckOpenMax = 12;
  localparam int StormIssuePct = 12;
  localparam int StormHoldMin = 100;
  localparam int StormHoldMax = 1500;
  localparam int StormFreeMin = 50;
  localparam int StormFreeMax = 700;
  localparam int StormStuckFrom = 35;
  localparam int StormStuckTo = 85;
  localparam int StormLatMin = 5;
  localparam int StormLatMax = 200;
  localparam int StormSnoopBound = 40;
  localparam int StormAfterGoMax = 12;
  localparam int StormDrainLimit = 30000;
  localparam int StormFlushGapMin = 500;
  localparam int StormFlushGapMax = 1500;
  localparam int StormMaskGapMin = 1200;
  localparam int StormMaskGapMax = 3000;
  localparam int StormIdleLimit = 3000;
  localparam int StormShown = 8;

  // Causes of a further read request of one line
  localparam int StormCauseUncached = 0;
  localparam int StormCauseLeft = 1;
  localparam int StormCauseSnoop = 2;
  localparam int StormCauseFlush = 3;
  localparam int StormCauseShared = 4;
  localparam int StormCauseAtomic = 5;
  localparam int StormCauseHeld = 6;
  localparam int StormCauseNone = 7;
  localparam int StormCauses = 8;

  // ===========================================================================
  // Run state
  // ===========================================================================
  static bit         storm_on;
  static bit         storm_watch;
  static bit         storm_flush_busy;
  static bit         storm_mask_busy;
  static bit         storm_flush_live;
  static int         storm_parts;
  static int         storm_stuck;
  static int         storm_part[MaxPorts];
  static bit         storm_pause[MaxPorts];
  static int         storm_open[MaxPorts];
  static int         storm_next_id[MaxPorts];
  static longint     storm_r_next[MaxPorts];
  static longint     storm_b_next[MaxPorts];
  static logic [7:0] storm_mask[2];
  static bit         storm_pairs;
  static line_addr_t storm_pool[$];
  static int         storm_writing[line_addr_t];
  static bit         storm_amo[line_addr_t];
  static eng_op      storm_live[$];
  static eng_op      storm_done[$];
  static host_txn    storm_snoops[$];
  static line_addr_t storm_flush_line[$];
  static int         storm_flush_kind[$];
  static longint     storm_flush_from[$];
  static longint     storm_flush_to[$];
  static int         storm_mask_changes;
  static int         storm_mask_skips;
  static int         storm_after_go;
  static int         storm_causes[StormCauses];
  static int         storm_first;
  static longint     storm_worst_snoop;
  static string      storm_late[$];
  static string      storm_hidden[$];

  // ===========================================================================
  // Lines and accesses
  // ===========================================================================
  static function automatic void storm_lines_of(eng_op op, ref line_addr_t lines[$]);
    lines.delete();
    for (int n = 0; n < int'(op.aw.len) + 1; n++) begin
      line_addr_t line = line_of(beat_addr(op.aw.addr, op.aw.len, op.aw.size, op.aw.burst, n));
      bit         seen = 0;
      foreach (lines[k]) if (lines[k] == line) seen = 1;
      if (!seen) lines.push_back(line);
    end
  endfunction

  static function automatic axi_id_t storm_id(tb_env env, int port);
    if (tb_rand::chance(50)) return axi_id_t'('h10 + tb_rand::below(3));
    for (int k = 0; k < 48; k++) begin
      axi_id_t id = axi_id_t'('h30 + (storm_next_id[port] + k) % 48);
      if (!env.ports[port].id_busy(id)) begin
        storm_next_id[port] = (storm_next_id[port] + k + 1) % 48;
        return id;
      end
    end
    return axi_id_t'('h30);
  endfunction

  // Writes wait while an atomic of their line is open, and atomics go only to
  // lines with no write open, so the model knows each atomic's old value
  static function automatic bit storm_may_write(line_addr_t lines[$]);
    foreach (lines[k]) if (storm_amo.exists(lines[k])) return 0;
    return 1;
  endfunction

  // A read of one line or, when the pool holds line pairs, of a pair
  static function automatic eng_op storm_read(tb_env env, int port, line_addr_t line, bit alloc);
    eng_agent    agent = env.ports[port];
    logic [3:0]  cache = alloc ? 4'b1111 : 4'b0011;
    axi_id_t     id = storm_id(env, port);
    int unsigned pick = tb_rand::below(100);
    int          size = int'(tb_rand::below(6));
    if (storm_pairs && pick < 15)
      return agent.make(0, paddr_of(line & ~line_addr_t'(1)), 3, 5, AxiBurstIncr, cache, id);
    if (storm_pairs && pick < 25)
      return agent.make(0, paddr_of(line) + 'h20, 3, 5, AxiBurstWrap, cache, id);
    if (pick < 60) return agent.make(0, paddr_of(line), 1, 5, AxiBurstIncr, cache, id);
    if (pick < 75) return agent.make(0, paddr_of(line) + 'h20, 1, 5, AxiBurstWrap, cache, id);
    if (pick < 85) return agent.make(0, paddr_of(line) + 'h10, 3, 4, AxiBurstWrap, cache, id);
    return agent.make(
        0,
        paddr_of(
            line
        ) + PaddrWidth'(tb_rand::below(
            64 >> size
        ) << size),
        0,
        size,
        AxiBurstIncr,
        cache,
        id
    );
  endfunction

  static function automatic eng_op storm_write(tb_env env, int port, line_addr_t line, bit alloc,
                                               bit full);
    eng_agent   agent = env.ports[port];
    logic [3:0] cache = alloc ? 4'b1111 : 4'b0011;
    axi_id_t    id = storm_id(env, port);
    eng_op      op;
    if (storm_pairs && tb_rand::chance(20)) begin
      op = agent.make(1, paddr_of(line & ~line_addr_t'(1)), 3, 5, AxiBurstIncr, cache, id);
      if (!full)
        foreach (op.wstrb[n])
        if (tb_rand::chance(50)) op.wstrb[n] &= AxiStrbWidth'(tb_rand::next());
      return op;
    end
    return agent.write_bytes(line, tb_rand::line(), full ? '1 : vfill_partial_mask(), alloc, id);
  endfunction

  static function automatic void storm_take(eng_op op);
    line_addr_t lines[$];
    storm_lines_of(op, lines);
    foreach (lines[k]) begin
      if (op.is_atomic) storm_amo[lines[k]] = 1;
      else if (op.is_write)
        storm_writing[lines[k]] = storm_writing.exists(lines[k]) ? storm_writing[lines[k]] + 1 : 1;
    end
    storm_open[op.port]++;
    storm_live.push_back(op);
  endfunction

  static function automatic void storm_retire();
    for (int i = storm_live.size() - 1; i >= 0; i--) begin
      eng_op      op = storm_live[i];
      line_addr_t lines[$];
      if (!op.done) continue;
      storm_lines_of(op, lines);
      foreach (lines[k]) begin
        if (op.is_atomic) storm_amo.delete(lines[k]);
        else if (op.is_write) begin
          storm_writing[lines[k]]--;
          if (storm_writing[lines[k]] == 0) storm_writing.delete(lines[k]);
        end
      end
      storm_open[op.port]--;
      storm_done.push_back(op);
      storm_live.delete(i);
    end
  endfunction

  // One access of a random line of the pool
  static function automatic void storm_issue(tb_env env, int port);
    line_addr_t  line = storm_pool[tb_rand::below(storm_pool.size())];
    int unsigned pick = tb_rand::below(100);
    line_addr_t  lines[$];
    line_t       value;
    eng_op       op;
    if (pick < 40) op = storm_read(env, port, line, 1);
    else if (pick < 47) op = storm_read(env, port, line, 0);
    else if (pick < 65) op = storm_write(env, port, line, 1, 0);
    else if (pick < 77) op = storm_write(env, port, line, 1, 1);
    else if (pick < 85) op = storm_write(env, port, line, 0, tb_rand::chance(50));
    else begin
      if (storm_writing.exists(line) || storm_amo.exists(line)) return;
      op = vfill_atomic(env, port, line);
    end
    storm_lines_of(op, lines);
    if (op.is_write && !storm_may_write(lines)) return;
    env.ports[port].push(op);
    storm_take(op);
  endfunction

  // ===========================================================================
  // Background processes
  // ===========================================================================
  static task automatic storm_traffic(tb_env env);
    while (storm_on) begin
      storm_retire();
      foreach (env.ports[p]) begin
        int limit = (p == storm_stuck) ? StormStuckOpenMax : StormOpenMax;
        if (!storm_pause[p] && storm_open[p] < limit && tb_rand::chance(StormIssuePct))
          storm_issue(env, p);
      end
      env.wait_cycles(1);
    end
  endtask

  static function automatic longint storm_stretch(bit held);
    if (held) return longint'(tb_rand::range(StormHoldMin, StormHoldMax));
    return longint'(tb_rand::range(StormFreeMin, StormFreeMax));
  endfunction

  // R and B of every port held low in random stretches, R of the stuck port
  // for good while it is stuck, nothing held on a port being drained
  static task automatic storm_holds(tb_env env);
    foreach (env.ports[p]) begin
      storm_r_next[p] = env.cycle + longint'(tb_rand::range(StormFreeMin, StormFreeMax));
      storm_b_next[p] = env.cycle + longint'(tb_rand::range(StormFreeMin, StormFreeMax));
    end
    while (storm_on) begin
      foreach (env.ports[p]) begin
        if (env.cycle >= storm_r_next[p]) begin
          env.ports[p].hold_r = !env.ports[p].hold_r;
          storm_r_next[p] = env.cycle + storm_stretch(env.ports[p].hold_r);
        end
        if (env.cycle >= storm_b_next[p]) begin
          env.ports[p].hold_b = !env.ports[p].hold_b;
          storm_b_next[p] = env.cycle + storm_stretch(env.ports[p].hold_b);
        end
        if (storm_pause[p]) begin
          env.ports[p].hold_r = 0;
          env.ports[p].hold_b = 0;
        end
        if (p == storm_stuck) env.ports[p].hold_r = 1;
      end
      env.wait_cycles(1);
    end
  endtask

  // Snoops right after a GO, and snoops queued on the pool's lines, most of
  // them on a line with a read open
  static task automatic storm_snoop_loop(tb_env env);
    h2d_snp_opcode_e ops[3] = '{SnpData, SnpInv, SnpCur};
    longint          arm_at = env.cycle + 30;
    longint          queue_at = env.cycle + 60;
    while (storm_on) begin
      if (env.host.snoop_after_go_txn != null) begin
        storm_snoops.push_back(env.host.snoop_after_go_txn);
        storm_after_go++;
        env.host.snoop_after_go_txn = null;
        arm_at = env.cycle + longint'(tb_rand::range(10, 150));
      end
      if (!env.host.snoop_after_go && env.cycle >= arm_at) begin
        env.host.snoop_after_go_op     = ops[tb_rand::below(3)];
        env.host.snoop_after_go_states = 5'b01110;
        env.host.snoop_after_go_delay  = int'(tb_rand::below(StormAfterGoMax + 1));
        env.host.snoop_after_go        = 1;
        arm_at                         = Never;
      end
      if (env.cycle >= queue_at) begin
        line_addr_t line = storm_pool[tb_rand::below(storm_pool.size())];
        if (tb_rand::chance(70) && storm_live.size() > 0) begin
          eng_op pick = storm_live[tb_rand::below(storm_live.size())];
          if (!pick.is_write) line = line_of(pick.aw.addr);
        end
        storm_snoops.push_back(env.host.snoop(line, ops[tb_rand::below(3)]));
        queue_at = env.cycle + longint'(tb_rand::range(30, 200));
      end
      env.wait_cycles(1);
    end
    env.host.snoop_after_go = 0;
    if (env.host.snoop_after_go_txn != null) storm_snoops.push_back(env.host.snoop_after_go_txn);
    env.host.snoop_after_go_txn = null;
  endtask

  // Flushes one at a time, never beside a way mask change. Most flushes by
  // address take a line that a read has open.
  static task automatic storm_flush_loop(tb_env env);
    longint last_busy;
    longint done_at;
    while (storm_on) begin
      line_addr_t  line = storm_pool[tb_rand::below(storm_pool.size())];
      int          part = int'(tb_rand::below(storm_parts));
      int unsigned pick = tb_rand::below(100);
      flush_cmd_e  cmd = pick < 60 ? FlushAddr : (pick < 85 ? FlushPartition : FlushAll);
      env.wait_cycles(int'(tb_rand::range(StormFlushGapMin, StormFlushGapMax)));
      while (storm_on && storm_mask_busy) env.wait_cycles(1);
      if (!storm_on) break;
      foreach (storm_live[i])
      if (!storm_live[i].is_write && tb_rand::chance(30)) line = line_of(storm_live[i].aw.addr);
      storm_flush_live = 1;
      storm_flush_line.push_back(line);
      storm_flush_kind.push_back(int'(cmd));
      storm_flush_from.push_back(env.cycle);
      storm_flush_to.push_back(Never);
      env.model.noalloc_window = cmd != FlushAddr;
      env.start_flush(cmd, part, line);
      env.wait_flush(last_busy, done_at, StormDrainLimit + StormCycles);
      env.model.noalloc_window = 0;
      storm_flush_to[storm_flush_to.size()-1] = done_at;
      storm_flush_live = 0;
      $display("[%0d] %s: %s done after %0d cycles", env.cycle, env.test_name, cmd.name(),
               done_at - storm_flush_from[storm_flush_from.size()-1]);
    end
    storm_flush_busy = 0;
  endtask

  // A partition's way mask is written only while its ports are idle and no
  // flush is busy. Its ports stop issuing and their channels are released;
  // when they do not drain in time, the change is given up.
  static task automatic storm_mask_loop(tb_env env);
    logic [7:0] choices[8] = '{8'h01, 8'h03, 8'h0f, 8'hff, 8'h10, 8'h30, 8'hf0, 8'h81};
    while (storm_on) begin
      int     part = int'(tb_rand::below(storm_parts));
      bit     idle = 0;
      longint from;
      env.wait_cycles(int'(tb_rand::range(StormMaskGapMin, StormMaskGapMax)));
      if (!storm_on) break;
      if (storm_stuck >= 0 && storm_part[storm_stuck] == part) continue;
      storm_mask_busy = 1;
      while (storm_flush_live) env.wait_cycles(1);
      foreach (env.ports[p]) if (storm_part[p] == part) storm_pause[p] = 1;
      from = env.cycle;
      while (!idle && env.cycle - from < longint'(StormIdleLimit)) begin
        idle = 1;
        foreach (env.ports[p])
        if (storm_part[p] == part && env.ports[p].outstanding() > 0) idle = 0;
        if (storm_stuck >= 0 && storm_part[storm_stuck] == part) idle = 0;
        if (!idle) env.wait_cycles(1);
      end
      if (idle) begin
        storm_mask[part] = choices[tb_rand::below(8)];
        env.set_way_mask(part, storm_mask[part]);
        storm_mask_changes++;
        $display("[%0d] %s: partition %0d way mask 0x%02h", env.cycle, env.test_name, part,
                 storm_mask[part]);
      end else begin
        storm_mask_skips++;
      end
      foreach (env.ports[p]) if (storm_part[p] == part) storm_pause[p] = 0;
      storm_mask_busy = 0;
    end
  endtask

  // B of a write of the line whose tracker had its GO before the snoop, when
  // the answer followed it, as the snoop also waits for that write
  static function automatic longint storm_write_before(tb_env env, line_addr_t line,
                                                       longint snooped, longint answered);
    longint latest = -1;
    eng_op  ops[$] = storm_done;
    foreach (storm_live[i]) ops.push_back(storm_live[i]);
    foreach (ops[i]) begin
      eng_op      op = ops[i];
      line_addr_t lines[$];
      bit         on_line = 0;
      bit         granted = 0;
      if (!op.is_write || !op.done) continue;
      if (op.t_addr > snooped || op.t_end <= snooped || op.t_end > answered) continue;
      storm_lines_of(op, lines);
      foreach (lines[k]) if (lines[k] == line) on_line = 1;
      if (!on_line) continue;
      foreach (env.model.req_history[k]) begin
        pin_req r = env.model.req_history[k];
        if (r.req.addr == line && r.req.opcode inside {D2hRdOwn, D2hRdOwnNoData} &&
            r.time_sent >= op.t_addr && r.time_go >= 0 && r.time_go <= snooped)
          granted = 1;
      end
      if (granted && op.t_end > latest) latest = op.t_end;
    end
    return latest;
  endfunction

  // A write of the line open at the snoop whose B left only after the answer,
  // with an ownership request of the line granted by then. The snoop may wait
  // for that write, which the pins do not show while B is held.
  static function automatic bit storm_write_hidden(tb_env env, line_addr_t line, longint snooped,
                                                   longint answered);
    eng_op ops[$] = storm_done;
    foreach (storm_live[i]) ops.push_back(storm_live[i]);
    foreach (ops[i]) begin
      eng_op op = ops[i];
      if (!op.is_write || op.t_addr <= 0 || op.t_addr > snooped) continue;
      if (op.done && op.t_end <= answered) continue;
      if (!storm_on_line(op, line)) continue;
      foreach (env.model.req_history[k]) begin
        pin_req r = env.model.req_history[k];
        if (r.req.addr == line && r.req.opcode inside {D2hRdOwn, D2hRdOwnNoData} &&
            r.time_sent >= op.t_addr && r.time_go >= 0 && r.time_go <= answered)
          return 1;
      end
    end
    return 0;
  endfunction

  static task automatic storm_monitor(tb_env env);
    int seen = 0;
    while (storm_watch) begin
      while (seen < env.model.snoop_latency.size()) begin
        longint  latency = env.model.snoop_latency[seen];
        longint  reference = env.model.now - latency;
        host_txn t = null;
        foreach (storm_snoops[i])
        if (storm_snoops[i].got_rsp && storm_snoops[i].t_rsp == env.model.now) t = storm_snoops[i];
        if (latency > longint'(StormSnoopBound) && t != null) begin
          longint written = storm_write_before(env, t.addr, t.t_snoop, t.t_rsp);
          if (written > reference) reference = written;
        end
        if (env.model.now - reference > longint'(StormSnoopBound) && t != null &&
            storm_write_hidden(
                env, t.addr, t.t_snoop, t.t_rsp
            )) begin
          storm_hidden.push_back($sformatf(
                                 "%s line 0x%0h, H2D Req at %0d, answered at %0d",
                                 t.snp_op.name(),
                                 t.addr,
                                 t.t_snoop,
                                 t.t_rsp
                                 ));
          reference = env.model.now;
        end
        if (env.model.now - reference > longint'(StormSnoopBound))
          storm_late.push_back($sformatf(
                               "%s answer at %0d, %0d cycles after its reference at %0d",
                               t == null ? "snoop" : $sformatf(
                                   "%s line 0x%0h, H2D Req at %0d,",
                                   t.snp_op.name(),
                                   t.addr,
                                   t.t_snoop
                               ),
                               env.model.now,
                               env.model.now - reference,
                               reference
                               ));
        if (env.model.now - reference > storm_worst_snoop)
          storm_worst_snoop = env.model.now - reference;
        seen++;
      end
      env.wait_cycles(1);
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================
  static function automatic bit storm_on_line(eng_op op, line_addr_t line);
    line_addr_t lines[$];
    storm_lines_of(op, lines);
    foreach (lines[k]) if (lines[k] == line) return 1;
    return 0;
  endfunction

  static function automatic bit storm_snooped(line_addr_t line, longint from, longint to);
    foreach (storm_snoops[k])
    if (storm_snoops[k].addr == line && storm_snoops[k].t_snoop > 0 &&
        storm_snoops[k].t_snoop >= from && storm_snoops[k].t_snoop <= to)
      return 1;
    return 0;
  endfunction

  // Any flush of everything or of a partition, since masks may share ways,
  // or a flush of the line by address, open some time between from and to
  static function automatic bit storm_flushed(line_addr_t line, longint from, longint to);
    foreach (storm_flush_line[k]) begin
      if (storm_flush_from[k] > to || storm_flush_to[k] < from) continue;
      if (storm_flush_kind[k] != int'(FlushAddr) || storm_flush_line[k] == line) return 1;
    end
    return 0;
  endfunction

  // Reads of the line open at a cycle, allocating or not
  static function automatic void storm_readers(line_addr_t line, longint at, bit alloc,
                                               ref eng_op found[$]);
    found.delete();
    foreach (storm_done[i]) begin
      eng_op op = storm_done[i];
      if (op.is_write || op.alloc() != alloc || op.t_addr <= 0 || op.t_addr > at || op.t_end < at)
        continue;
      if (storm_on_line(op, line)) found.push_back(op);
    end
  endfunction

  static function automatic bit storm_read_kind(d2h_req_opcode_e op);
    return op inside {D2hRdShared, D2hRdAny, D2hRdCurr};
  endfunction

  // Every allocating read request of a pool line after the first of its
  // round needs a cause: the one before was not cached, the line left or was
  // taken for a write, a snoop or a flush came between, or other reads of
  // the line may have been served from that fill and freed it. Without any
  // of these, an atomic that took a kept way of the set or a held R of the
  // read's port, one read open through both requests was fetched twice.
  static function automatic void storm_count_fetches(tb_env env, longint start);
    int shown = 0;
    storm_first = 0;
    foreach (storm_causes[c]) storm_causes[c] = 0;
    foreach (storm_pool[l]) begin
      line_addr_t line = storm_pool[l];
      pin_req     earlier = null;
      bit         between = 0;
      foreach (env.model.req_history[i]) begin
        pin_req r = env.model.req_history[i];
        int     cause;
        eng_op  readers_then[$];
        eng_op  readers_now[$];
        if (r.time_sent < start || r.req.addr != line) continue;
        if (!storm_read_kind(r.req.opcode)) begin
          between = 1;
          continue;
        end
        // RdCurr of a non-allocating read says nothing of the allocating ones
        if (r.req.opcode == D2hRdCurr) begin
          storm_readers(line, r.time_sent, 0, readers_then);
          if (readers_then.size() > 0) continue;
        end
        if (r.req.opcode == D2hRdCurr || earlier == null) begin
          if (r.req.opcode != D2hRdCurr) storm_first++;
          earlier = r;
          between = 0;
          continue;
        end
        if (earlier.req.opcode == D2hRdCurr || !earlier.go_seen ||
            earlier.go_state inside {GoI, GoErr})
          cause = StormCauseUncached;
        else if (between) cause = StormCauseLeft;
        else if (storm_snooped(line, earlier.time_sent, r.time_sent)) cause = StormCauseSnoop;
        else if (storm_flushed(line, earlier.time_sent, r.time_sent)) cause = StormCauseFlush;
        else if (env.model.taken_by_atomic(line, earlier.time_done, r.time_sent, -1))
          cause = StormCauseAtomic;
        else begin
          storm_readers(line, earlier.time_sent, 1, readers_then);
          storm_readers(line, r.time_sent, 1, readers_now);
          cause = (readers_then.size() == 1 && readers_now.size() == 1 && readers_then[0] == readers_now[0]) ?
              StormCauseNone : StormCauseShared;
          if (cause == StormCauseNone && env.model.r_held_between(
                  readers_then[0].port, earlier.time_done, r.time_sent
              ))
            cause = StormCauseHeld;
          if (cause == StormCauseNone) begin
            if (shown < StormShown)
              $display(
                  "  line 0x%0h fetched twice for %s, AR at %0d: %s at %0d (GO %s at %0d), then %s at %0d, nothing between",
                  line,
                  readers_then[0].name(),
                  readers_then[0].t_addr,
                  earlier.req.opcode.name(),
                  earlier.time_sent,
                  earlier.go_state.name(),
                  earlier.time_go,
                  r.req.opcode.name(),
                  r.time_sent
              );
            shown++;
          end
        end
        storm_causes[cause]++;
        earlier = r;
        between = 0;
      end
    end
  endfunction

  // An error response needs a GO-Err of a request of its line sent while the
  // access was open, or a GO-I of the RdOwn of an atomic
  static function automatic void storm_check_responses(tb_env env, ref int errors_seen);
    foreach (storm_done[i]) begin
      eng_op      op = storm_done[i];
      line_addr_t lines[$];
      bit         failed = op.is_write && op.bresp != AxiRespOkay;
      bit         explained = 0;
      foreach (op.rresp[n]) if (op.rresp[n] != AxiRespOkay) failed = 1;
      if (!failed) continue;
      errors_seen++;
      storm_lines_of(op, lines);
      foreach (env.model.req_history[k]) begin
        pin_req r = env.model.req_history[k];
        bit     mine = 0;
        foreach (lines[j]) if (lines[j] == r.req.addr) mine = 1;
        if (!mine || r.time_sent < op.t_addr || r.time_sent > op.t_end || !r.go_seen) continue;
        if (r.go_state == GoErr) explained = 1;
        if (op.is_atomic && r.go_state == GoI && r.req.opcode == D2hRdOwn) explained = 1;
      end
      if (!explained)
        env.model.error($sformatf(
                        "%s, address at %0d, done at %0d: error response with no GO-Err of its line",
                        op.name(),
                        op.t_addr,
                        op.t_end
                        ));
    end
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================
  // Every port reads, writes in part and in full, with and without
  // allocation, and issues atomics on the lines of one set, or of two sets in
  // neighbouring banks (even seeds) with bursts that cross from one to the
  // other. The host answers at 5 to 200 cycles with some GO-I and GO-Err,
  // snoops the lines, also right after GOs, and the test flushes by address,
  // by partition and everything, one flush at a time. Two partitions, where
  // the build has them, share the sets under way masks that change while
  // their ports are idle. Every port holds R and B low in random stretches,
  // and one port holds R for good from 35% to 85% of the run.
  //
  // The reference model checks data and messages. Every access must end,
  // error responses need a GO-Err of their line, and snoops are answered
  // within 40 cycles (Interface Specification, section Limits), except that
  // an answer after a write of its line whose B is held cannot be judged. A line
  // fetched twice by RdShared for one read with no cause between (section GO
  // outcomes) is counted and fails the run only with +KEEP_ONCE.
  static task automatic t_keep_storm(tb_env env);
    int          seed = test_seed();
    int          ports = env.ports.size();
    int          sets = (seed % 2 == 0) ? 2 : 1;
    int          bank = (sets == 2) ? 2 * ((seed / 2) % 2) : seed % int'(NumBanks);
    int          set = (5 + 11 * seed) % int'(env.cfg.bank_sets);
    int          cycles = StormCycles;
    int          reads = 0;
    int          writes = 0;
    int          atomics = 0;
    int          errors_seen = 0;
    int          answered_i = 0;
    int          answered_err = 0;
    int          stuck_port = seed % env.ports.size();
    longint      worst_beside = 0;
    string       worst_text = "none";
    bit          once = $test$plusargs("KEEP_ONCE");
    bit          drained = 0;
    longint      start;
    longint      stuck_from;
    longint      stuck_to;
    longint      released;
    string       what;

    void'($value$plusargs("CYCLES=%d", cycles));
    storm_parts = (env.cfg.num_partitions >= 2) ? 2 : 1;
    case ((seed - 1) % 4)
      0: storm_mask = '{8'h01, 8'h10};
      1: storm_mask = '{8'h03, 8'h30};
      2: storm_mask = '{8'hff, 8'hff};
      default: storm_mask = '{8'h0f, 8'hff};
    endcase
    storm_pairs = sets == 2;

    env.cfg.valid_gap_max    = 2;
    env.cfg.ready_pct        = 90;
    env.cfg.d2h_init_credits = 64;
    env.cfg.fixed_latency    = 0;
    env.cfg.lat_min          = StormLatMin;
    env.cfg.lat_max          = StormLatMax;
    env.cfg.max_reads        = 32;
    env.cfg.max_writes       = 32;
    env.cfg.go_i_pct         = 6;
    env.cfg.go_err_pct       = 3;
    env.cfg.go_i_own_pct     = 3;
    env.cfg.go_err_own_pct   = 2;
    env.cfg.go_err_wr_pct    = 2;
    env.cfg.go_err_ev_pct    = 1;
    env.watchdog_limit       = longint'(cycles) * 8 + 200000;
    env.hang_limit           = longint'(cycles) + longint'(StormDrainLimit);
    start_up(env);

    // Partitions, masks and lines
    for (int part = 0; part < storm_parts; part++) env.set_way_mask(part, storm_mask[part]);
    foreach (env.ports[p]) begin
      storm_part[p] = p % storm_parts;
      if (storm_parts > 1) env.set_port_part(p, storm_part[p]);
      storm_open[p]       = 0;
      storm_next_id[p]    = p;
      storm_pause[p]      = 0;
      env.ports[p].hold_r = 0;
      env.ports[p].hold_b = 0;
    end
    storm_pool.delete();
    for (int k = 0; k < StormTagsPerSet; k++)
      for (int s = 0; s < sets; s++)
        storm_pool.push_back(line_at(env, bank + s, set, StormTag + k));
    storm_stuck = -1;
    env.wait_cycles(4);
    what = $sformatf(
        "%0d set%s at bank %0d set %0d, %0d lines, masks 0x%02h%s, port %0d stuck",
        sets,
        sets > 1 ? "s" : "",
        bank,
        set,
        storm_pool.size(),
        storm_mask[0],
        storm_parts > 1 ? $sformatf(
            " and 0x%02h", storm_mask[1]
        ) : "",
        seed % ports
    );
    $display("%s: %s, host at %0d to %0d cycles", env.test_name, what, StormLatMin, StormLatMax);

    storm_writing.delete();
    storm_amo.delete();
    storm_live.delete();
    storm_done.delete();
    storm_snoops.delete();
    storm_flush_line.delete();
    storm_flush_kind.delete();
    storm_flush_from.delete();
    storm_flush_to.delete();
    storm_late.delete();
    storm_hidden.delete();
    storm_mask_changes = 0;
    storm_mask_skips   = 0;
    storm_after_go     = 0;
    storm_worst_snoop  = 0;
    storm_flush_live   = 0;
    storm_mask_busy    = 0;
    start              = env.cycle;
    storm_on           = 1;
    storm_watch        = 1;
    storm_flush_busy   = 1;
    // The first request of the storm is answered GO-Err, so the error paths are
    // reached in every seed and build, not only by chance
    env.host.forced_go       = GoErr;
    env.host.forced_go_valid = 1;
    fork
      storm_traffic(env);
      storm_holds(env);
      storm_snoop_loop(env);
      storm_flush_loop(env);
      storm_mask_loop(env);
      storm_monitor(env);
    join_none

    // One port stuck on R through the middle of the run
    env.wait_cycles(cycles * StormStuckFrom / 100);
    storm_stuck = seed % ports;
    stuck_from  = env.cycle;
    $display("[%0d] %s: port %0d holds R from now", env.cycle, env.test_name, storm_stuck);
    env.wait_cycles(cycles * (StormStuckTo - StormStuckFrom) / 100);
    env.ports[storm_stuck].hold_r = 0;
    storm_stuck = -1;
    stuck_to    = env.cycle;
    $display("[%0d] %s: R released after %0d cycles", env.cycle, env.test_name,
             stuck_to - stuck_from);
    env.wait_cycles(cycles - cycles * StormStuckTo / 100);

    // Traffic stops, channels released, every access answered
    storm_on = 0;
    env.wait_cycles(2);
    foreach (env.ports[p]) begin
      env.ports[p].hold_r = 0;
      env.ports[p].hold_b = 0;
    end
    released = env.cycle;
    while (storm_flush_busy) env.wait_cycles(1);
    while (env.cycle - released < longint'(StormDrainLimit)) begin
      storm_retire();
      if (storm_live.size() == 0) begin
        drained = 1;
        break;
      end
      env.wait_cycles(1);
    end
    env.cfg.max_errors = env.model.errors + 100;
    if (!drained) begin
      foreach (storm_live[i])
      $display("  open %s since %0d", storm_live[i].name(), storm_live[i].t_addr);
      env.report_outstanding();
      env.model.error($sformatf(
                      "%0d accesses open %0d cycles after the traffic stopped",
                      storm_live.size(),
                      StormDrainLimit
                      ));
    end
    env.wait_quiet(StormDrainLimit);
    $display("[%0d] %s: every access done %0d cycles after the channels were released", env.cycle,
             env.test_name, env.cycle - released);
    env.wait_cycles(2);
    storm_watch = 0;

    // Figures and checks
    foreach (storm_done[i]) begin
      if (storm_done[i].is_atomic) atomics++;
      else if (storm_done[i].is_write) writes++;
      else reads++;
    end
    foreach (storm_done[i]) begin
      eng_op op = storm_done[i];
      if (op.port == stuck_port || op.t_addr < stuck_from || op.t_addr > stuck_to) continue;
      if (op.t_end - op.t_addr > worst_beside) begin
        worst_beside = op.t_end - op.t_addr;
        worst_text   = $sformatf("%s, address at %0d", op.name(), op.t_addr);
      end
    end
    storm_check_responses(env, errors_seen);
    storm_count_fetches(env, start);
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.time_sent < start || !r.go_seen) continue;
      if (r.go_state == GoI && r.req.opcode != D2hRdCurr &&
          !(r.req.opcode inside {D2hItoMWr, D2hWrCur, D2hWrInv, D2hCleanEvict, D2hDirtyEvict, D2hClFlush, D2hCacheFlushed}))
        answered_i++;
      if (r.go_state == GoErr) answered_err++;
    end
    $display(
        "%s: %s; %0d reads, %0d writes, %0d atomics, %0d error responses, %0d snoops (%0d after a GO), %0d flushes, %0d mask changes (%0d given up), %0d requests answered GO-I and %0d GO-Err",
        env.test_name, what, reads, writes, atomics, errors_seen, storm_snoops.size(),
        storm_after_go, storm_flush_line.size(), storm_mask_changes, storm_mask_skips, answered_i,
        answered_err);
    $display(
        "%s: RdShared %0d RdCurr %0d RdOwn %0d; first fetches of a line %0d, again after a non-cacheable answer %0d, after the line left or was taken for a write %0d, after a snoop %0d, after a flush %0d, with other reads open %0d, after an atomic of the set %0d, after a held R %0d, for one read with no cause %0d",
        env.test_name, count_of(env, D2hRdShared), count_of(env, D2hRdCurr), count_of(env, D2hRdOwn
        ), storm_first, storm_causes[StormCauseUncached], storm_causes[StormCauseLeft],
        storm_causes[StormCauseSnoop], storm_causes[StormCauseFlush],
        storm_causes[StormCauseShared], storm_causes[StormCauseAtomic],
        storm_causes[StormCauseHeld], storm_causes[StormCauseNone]);
    $display("%s: worst snoop answer %0d cycles after its reference", env.test_name,
             storm_worst_snoop);
    $display("%s: longest access of another port begun while port %0d held R: %0d cycles (%s)",
             env.test_name, stuck_port, worst_beside, worst_text);
    foreach (storm_late[i]) $display("  late snoop answer: %s", storm_late[i]);
    foreach (storm_hidden[i])
      $display(
          "  snoop answer past 40 cycles not judged, its line's write held on B: %s",
          storm_hidden[i]
      );
    if (storm_late.size() > 0)
      env.model.error($sformatf(
                      "%0d snoops answered after more than %0d cycles, worst %0d",
                      storm_late.size(),
                      StormSnoopBound,
                      storm_worst_snoop
                      ));
    if (once && storm_causes[StormCauseNone] > 0)
      env.model.error($sformatf(
                      "%0d lines fetched twice for one read with no snoop, flush, non-cacheable answer or write between",
                      storm_causes[StormCauseNone]
                      ));

    // Nothing of the setting left out
    if (reads == 0 || writes == 0 || atomics == 0)
      env.model.error($sformatf(
                      "%0d reads, %0d writes and %0d atomics done, some of each expected",
                      reads,
                      writes,
                      atomics
                      ));
    if (storm_first == 0) env.model.error("no read of the pool missed");
    if (storm_flush_line.size() == 0) env.model.error("no flush done");
    if (storm_after_go == 0) env.model.error("no snoop sent after a GO");
    if (answered_i + answered_err == 0) env.model.error("no request answered GO-I or GO-Err");

    env.measure({env.test_name, "_snoop"}, real'(storm_worst_snoop));
    env.measure({env.test_name, "_beside_stuck"}, real'(worst_beside));
    env.measure({env.test_name, "_fetch_first"}, real'(storm_first));
    env.measure({env.test_name, "_fetch_no_cause"}, real'(storm_causes[StormCauseNone]));
    env.measure({env.test_name, "_fetch_shared"}, real'(storm_causes[StormCauseShared]));
    for (int part = 0; part < storm_parts; part++) env.set_way_mask(part, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_vadv_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "keep_storm": t_keep_storm(env);
      default:      found = 0;
    endcase
  endtask
