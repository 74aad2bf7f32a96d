// -----------------------------------------------------------------------------
// tests_vkeep.svh : read fills of a crowded set under long R holds
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int VkeepCycles = 14000;
  localparam int VkeepGoodCycles = 5000;
  localparam int VkeepTagA = 7100;
  localparam int VkeepTagB = 7300;
  localparam int VkeepTagOwn = 7500;
  localparam int VkeepIssuePct = 20;
  localparam int VkeepLimit = 3;
  localparam int VkeepHoldMin = 300;
  localparam int VkeepHoldMax = 3000;
  localparam int VkeepGapMin = 100;
  localparam int VkeepGapMax = 500;
  localparam int VkeepDelayMin = 200;
  localparam int VkeepDelayMax = 700;
  localparam int VkeepDrainLimit = 20000;
  localparam int VkeepSnoopBound = 40;
  localparam int VkeepAfterGoMax = 12;
  localparam int VkeepFlushGapMin = 400;
  localparam int VkeepFlushGapMax = 1200;
  localparam int VkeepLatMin = 5;
  localparam int VkeepLatMax = 200;
  localparam int VkeepShown = 8;

  // Test kinds
  localparam int VkeepOwn = 0;
  localparam int VkeepCross = 1;
  localparam int VkeepSnoop = 2;
  localparam int VkeepMixed = 3;

  // ===========================================================================
  // Run state
  // ===========================================================================
  static bit         vkeep_on;
  static bit         vkeep_watch;
  static bit         vkeep_flush_busy;
  static int         vkeep_kind;
  static int         vkeep_parts;
  static int         vkeep_part[MaxPorts];
  static logic [7:0] vkeep_mask[2];
  static bit         vkeep_held[MaxPorts];
  static bit         vkeep_gen[MaxPorts];
  static int         vkeep_open[MaxPorts];
  static int         vkeep_next_id[MaxPorts];
  static line_addr_t vkeep_pool[2][$];
  static line_addr_t vkeep_own[MaxPorts][$];
  static bit         vkeep_busy[line_addr_t];
  static eng_op      vkeep_live[$];
  static eng_op      vkeep_done[$];
  static host_txn    vkeep_snoops[$];
  static line_addr_t vkeep_flush_line[$];
  static int         vkeep_flush_kind[$];
  static int         vkeep_flush_part[$];
  static longint     vkeep_flush_from[$];
  static longint     vkeep_flush_to[$];
  static longint     vkeep_win_from[$];
  static longint     vkeep_win_to[$];
  static bit [MaxPorts-1:0] vkeep_win_must[$];
  static bit [MaxPorts-1:0] vkeep_win_held[$];
  static int         vkeep_rounds;
  static int         vkeep_first;
  static int         vkeep_causes[RefetchCauses];
  static int         vkeep_unexplained;
  static int         vkeep_after_go[VkeepAfterGoMax+1];
  static longint     vkeep_worst_snoop;
  static string      vkeep_late[$];


  // ===========================================================================
  // Helpers
  // ===========================================================================
  static function automatic void vkeep_lines(eng_op op, ref line_addr_t lines[$]);
    lines.delete();
    for (int n = 0; n < int'(op.aw.len) + 1; n++) begin
      line_addr_t line = line_of(beat_addr(op.aw.addr, op.aw.len, op.aw.size, op.aw.burst, n));
      bit         seen = 0;
      foreach (lines[k]) if (lines[k] == line) seen = 1;
      if (!seen) lines.push_back(line);
    end
  endfunction

  static function automatic bit vkeep_free(line_addr_t lines[$]);
    foreach (lines[k]) if (vkeep_busy.exists(lines[k])) return 0;
    return 1;
  endfunction

  static function automatic int vkeep_ways(logic [7:0] mask);
    int count = 0;
    for (int w = 0; w < 8; w++) count += int'(mask[w]);
    return count;
  endfunction

  static function automatic bit vkeep_in_set(line_addr_t line);
    for (int part = 0; part < 2; part++)
    foreach (vkeep_pool[part][k]) if (vkeep_pool[part][k] == line) return 1;
    for (int port = 0; port < MaxPorts; port++)
    foreach (vkeep_own[port][k]) if (vkeep_own[port][k] == line) return 1;
    return 0;
  endfunction

  // An ID from a small group, so that reads of one port share IDs and the
  // younger ones wait behind the older on R
  static function automatic axi_id_t vkeep_id(tb_env env, int port, bit shared);
    if (shared) return axi_id_t'('h10 + tb_rand::below(3));
    for (int k = 0; k < 32; k++) begin
      axi_id_t id = axi_id_t'('h40 + (vkeep_next_id[port] + k) % 32);
      if (!env.ports[port].id_busy(id)) begin
        vkeep_next_id[port] = (vkeep_next_id[port] + k + 1) % 32;
        return id;
      end
    end
    return axi_id_t'('h40);
  endfunction

  // A read of line in one of the burst shapes: one line, four lines INCR, a
  // WRAP of two lines that starts inside its first line, or a WRAP of one line
  static function automatic eng_op vkeep_read_op(tb_env env, int port, line_addr_t line, bit alloc,
                                                 axi_id_t id);
    eng_agent   agent = env.ports[port];
    logic [3:0] cache = alloc ? 4'b1111 : 4'b0011;
    int unsigned pick = tb_rand::below(100);
    if (pick < 55) return agent.make(0, paddr_of(line), 1, 5, AxiBurstIncr, cache, id);
    if (pick < 70 && line % 64 <= 60)
      return agent.make(0, paddr_of(line), 7, 5, AxiBurstIncr, cache, id);
    if (pick < 70) return agent.make(0, paddr_of(line), 1, 5, AxiBurstIncr, cache, id);
    if (pick < 90) return agent.make(0, paddr_of(line) + 'h20, 3, 5, AxiBurstWrap, cache, id);
    return agent.make(0, paddr_of(line) + 'h20, 1, 5, AxiBurstWrap, cache, id);
  endfunction

  static function automatic void vkeep_take(eng_op op);
    line_addr_t lines[$];
    vkeep_lines(op, lines);
    foreach (lines[k]) vkeep_busy[lines[k]] = 1;
    vkeep_open[op.port]++;
    vkeep_live.push_back(op);
  endfunction

  // Push op when every line it touches is free
  static function automatic bit vkeep_push(tb_env env, eng_op op);
    line_addr_t lines[$];
    vkeep_lines(op, lines);
    if (!vkeep_free(lines)) return 0;
    env.ports[op.port].push(op);
    vkeep_take(op);
    return 1;
  endfunction

  static function automatic void vkeep_retire();
    for (int i = vkeep_live.size() - 1; i >= 0; i--) begin
      eng_op      op = vkeep_live[i];
      line_addr_t lines[$];
      if (!op.done) continue;
      vkeep_lines(op, lines);
      foreach (lines[k]) vkeep_busy.delete(lines[k]);
      vkeep_open[op.port]--;
      vkeep_done.push_back(op);
      vkeep_live.delete(i);
    end
  endfunction

  static function automatic line_addr_t vkeep_pick_line(line_addr_t pool[$]);
    line_addr_t free_lines[$];
    foreach (pool[k]) if (!vkeep_busy.exists(pool[k])) free_lines.push_back(pool[k]);
    if (free_lines.size() == 0) return '1;
    return free_lines[tb_rand::below(free_lines.size())];
  endfunction

  // One access of a free line of the port's partition
  static function automatic void vkeep_issue(tb_env env, int port);
    line_addr_t  line = vkeep_pick_line(vkeep_pool[vkeep_part[port]]);
    int unsigned pick = tb_rand::below(100);
    axi_id_t     id = vkeep_id(env, port, 0);
    eng_op       op;
    if (line == '1) return;
    if (vkeep_kind != VkeepMixed || pick < 50) op = vkeep_read_op(env, port, line, 1, id);
    else if (pick < 60) op = vkeep_read_op(env, port, line, 0, id);
    else if (pick < 75)
      op = env.ports[port].write_bytes(line, tb_rand::line(), vfill_partial_mask(), 1, id);
    else if (pick < 85) op = env.ports[port].write_bytes(line, tb_rand::line(), '1, 1, id);
    else if (pick < 90)
      op = env.ports[port].write_bytes(line, tb_rand::line(), vfill_partial_mask(), 0, id);
    else op = vfill_atomic(env, port, line);
    void'(vkeep_push(env, op));
  endfunction

  // ===========================================================================
  // Rounds of a held port
  // ===========================================================================
  // The oldest read of the round has its line held at the host behind a
  // snoop, so its fill comes after those of the younger reads, which take
  // every allowed way of the set and more reads than the port has return
  // slots. Every line of the round is first invalidated by SnpInv, so each
  // read misses. Half the rounds give all reads one ID.
  static task automatic vkeep_round(tb_env env, int port);
    int              part = vkeep_part[port];
    int              younger = vkeep_ways(vkeep_mask[part]) + 4 + int'(tb_rand::below(2));
    bit              one_id = tb_rand::chance(50);
    axi_id_t         id = vkeep_id(env, port, 1);
    line_addr_t      lines[$];
    host_txn         clears[$];
    host_txn         blocker;
    eng_op           op;
    h2d_snp_opcode_e ops[3] = '{SnpData, SnpInv, SnpCur};

    // Lines set aside and invalidated
    for (int k = 0; k <= younger; k++) begin
      line_addr_t line = vkeep_pick_line(vkeep_own[port]);
      if (line == '1) break;
      vkeep_busy[line] = 1;
      lines.push_back(line);
      clears.push_back(env.host.snoop(line, SnpInv));
    end
    foreach (clears[k]) begin
      env.wait_txn(clears[k], VkeepDrainLimit);
      vkeep_snoops.push_back(clears[k]);
    end
    foreach (lines[k]) vkeep_busy.delete(lines[k]);
    if (lines.size() == 0) return;

    // Oldest read behind a slow snoop at the host
    blocker = env.host.snoop(lines[0], ops[tb_rand::below(3)]);
    blocker.snoop_delay = tb_rand::range(VkeepDelayMin, VkeepDelayMax);
    vkeep_snoops.push_back(blocker);
    op = env.ports[port].make(0, paddr_of(lines[0]), 1, 5, AxiBurstIncr, 4'b1111, id);
    void'(vkeep_push(env, op));
    foreach (lines[k]) if (k > 0) vkeep_busy[lines[k]] = 1;
    env.wait_cycles(4);

    // Younger reads of the set
    for (int k = 1; k < lines.size(); k++) begin
      vkeep_busy.delete(lines[k]);
      op = vkeep_read_op(env, port, lines[k], 1, one_id ? id : vkeep_id(env, port, 1));
      if (!vkeep_push(env, op))
        void'(vkeep_push(env, env.ports[port].read_line(lines[k], 1, op.aw.id)));
      env.wait_cycles(int'(tb_rand::range(1, 4)));
    end
    vkeep_rounds++;
    $display(
        "[%0d] %s: port %0d round, line 0x%0h behind a snoop for %0d cycles, %0d younger reads%s",
        env.cycle, env.test_name, port, lines[0], blocker.snoop_delay, lines.size() - 1,
        one_id ? ", one ID" : "");
  endtask

  // R ready again, and the round's reads given time to finish
  static task automatic vkeep_release(tb_env env, int port);
    longint from;
    vkeep_held[port]       = 0;
    env.ports[port].hold_r = 0;
    env.wait_cycles(int'(tb_rand::range(VkeepGapMin, VkeepGapMax)));
    from = env.cycle;
    while (vkeep_open[port] > 0 && env.cycle - from < longint'(VkeepHoldMax)) env.wait_cycles(1);
  endtask

  // Set lines the held ports have open
  static function automatic int vkeep_held_lines();
    int count = 0;
    foreach (vkeep_live[i]) begin
      line_addr_t lines[$];
      if (!vkeep_held[vkeep_live[i].port]) continue;
      vkeep_lines(vkeep_live[i], lines);
      foreach (lines[k]) if (vkeep_in_set(lines[k])) count++;
    end
    return count;
  endfunction

  // A port must keep completing beside the holds when some allowed way of
  // its partition cannot be pending for a held port's line
  static function automatic bit vkeep_must(int port, int held_lines);
    logic [7:0] held_mask = '0;
    logic [7:0] mask = vkeep_mask[vkeep_part[port]];
    int         shared;
    foreach (vkeep_held[p]) if (vkeep_held[p]) held_mask |= vkeep_mask[vkeep_part[p]];
    shared = vkeep_ways(mask & held_mask) - held_lines;
    return vkeep_ways(mask & ~held_mask) + (shared > 0 ? shared : 0) > 0;
  endfunction

  static task automatic vkeep_window(tb_env env, int cycles);
    int                held_lines = vkeep_held_lines();
    bit [MaxPorts-1:0] must = '0;
    bit [MaxPorts-1:0] held = '0;
    foreach (env.ports[p]) begin
      must[p] = !vkeep_held[p] && vkeep_must(p, held_lines);
      held[p] = vkeep_held[p];
    end
    vkeep_win_from.push_back(env.cycle);
    vkeep_win_to.push_back(env.cycle + longint'(cycles));
    vkeep_win_must.push_back(must);
    vkeep_win_held.push_back(held);
    env.wait_cycles(cycles);
  endtask

  // ===========================================================================
  // Background processes
  // ===========================================================================
  static task automatic vkeep_traffic(tb_env env);
    while (vkeep_on) begin
      vkeep_retire();
      foreach (env.ports[p])
      if (vkeep_gen[p] && !vkeep_held[p] && vkeep_open[p] < VkeepLimit && tb_rand::chance(
              VkeepIssuePct
          ))
        vkeep_issue(env, p);
      env.wait_cycles(1);
    end
  endtask

  // Snoops right after a GO, up to a few cycles past the fill, and snoops
  // queued on the set's lines, most of them on a line a held port reads
  static task automatic vkeep_snoop_loop(tb_env env);
    h2d_snp_opcode_e ops[3] = '{SnpData, SnpInv, SnpCur};
    longint          arm_at = env.cycle + 30;
    longint          queue_at = env.cycle + 60;
    int              delay = 0;
    while (vkeep_on) begin
      if (env.host.snoop_after_go_txn != null) begin
        vkeep_snoops.push_back(env.host.snoop_after_go_txn);
        vkeep_after_go[delay]++;
        env.host.snoop_after_go_txn = null;
        arm_at = env.cycle + longint'(tb_rand::range(10, 120));
      end
      if (!env.host.snoop_after_go && env.cycle >= arm_at) begin
        delay = int'(tb_rand::below(VkeepAfterGoMax + 1));
        env.host.snoop_after_go_op     = ops[tb_rand::below(3)];
        env.host.snoop_after_go_states = 5'b01110;
        env.host.snoop_after_go_delay  = delay;
        env.host.snoop_after_go        = 1;
        arm_at                         = Never;
      end
      if (env.cycle >= queue_at) begin
        int         part = int'(tb_rand::below(vkeep_parts));
        line_addr_t line = vkeep_pool[part][tb_rand::below(vkeep_pool[part].size())];
        if (tb_rand::chance(70) && vkeep_live.size() > 0) begin
          eng_op pick = vkeep_live[tb_rand::below(vkeep_live.size())];
          line = line_of(pick.aw.addr);
        end
        vkeep_snoops.push_back(env.host.snoop(line, ops[tb_rand::below(3)]));
        queue_at = env.cycle + longint'(tb_rand::range(40, 250));
      end
      env.wait_cycles(1);
    end
    env.host.snoop_after_go = 0;
    if (env.host.snoop_after_go_txn != null) vkeep_snoops.push_back(env.host.snoop_after_go_txn);
    env.host.snoop_after_go_txn = null;
  endtask

  // Flushes by address of lines that held ports read, and flushes of a
  // partition or of everything, one at a time
  static task automatic vkeep_flush_loop(tb_env env);
    longint last_busy;
    longint done_at;
    while (vkeep_on) begin
      int          part = int'(tb_rand::below(vkeep_parts));
      line_addr_t  line = vkeep_pool[part][tb_rand::below(vkeep_pool[part].size())];
      int unsigned pick = tb_rand::below(100);
      flush_cmd_e  cmd = pick < 60 ? FlushAddr : (pick < 85 ? FlushPartition : FlushAll);
      env.wait_cycles(int'(tb_rand::range(VkeepFlushGapMin, VkeepFlushGapMax)));
      if (!vkeep_on) break;
      foreach (vkeep_live[i])
      if (vkeep_held[vkeep_live[i].port] && !vkeep_live[i].is_write && tb_rand::chance(40)) begin
        line = line_of(vkeep_live[i].aw.addr);
        part = vkeep_part[vkeep_live[i].port];
      end
      vkeep_flush_line.push_back(line);
      vkeep_flush_kind.push_back(int'(cmd));
      vkeep_flush_part.push_back(part);
      vkeep_flush_from.push_back(env.cycle);
      vkeep_flush_to.push_back(Never);
      env.model.noalloc_window = cmd != FlushAddr;
      env.start_flush(cmd, part, line);
      env.wait_flush(last_busy, done_at, VkeepDrainLimit + VkeepGoodCycles * 4);
      env.model.noalloc_window = 0;
      vkeep_flush_to[vkeep_flush_to.size()-1] = done_at;
      $display("[%0d] %s: %s done after %0d cycles", env.cycle, env.test_name, cmd.name(),
               done_at - vkeep_flush_from[vkeep_flush_from.size()-1]);
    end
    vkeep_flush_busy = 0;
  endtask

  // B of a write of the line whose tracker had its GO before the snoop, when
  // the answer followed it, as the snoop also waits for that write
  static function automatic longint vkeep_write_before(tb_env env, line_addr_t line,
                                                       longint snooped, longint answered);
    longint latest = -1;
    eng_op  ops[$] = vkeep_done;
    foreach (vkeep_live[i]) ops.push_back(vkeep_live[i]);
    foreach (ops[i]) begin
      eng_op op = ops[i];
      bit    granted = 0;
      if (!op.is_write || !op.done || line_of(op.aw.addr) != line) continue;
      if (op.t_addr > snooped || op.t_end <= snooped || op.t_end > answered) continue;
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

  static task automatic vkeep_monitor(tb_env env);
    int seen = 0;
    while (vkeep_watch) begin
      while (seen < env.model.snoop_latency.size()) begin
        longint latency = env.model.snoop_latency[seen];
        longint reference = env.model.now - latency;
        if (latency > longint'(VkeepSnoopBound)) begin
          host_txn t = null;
          foreach (vkeep_snoops[i])
          if (vkeep_snoops[i].got_rsp && vkeep_snoops[i].t_rsp == env.model.now)
            t = vkeep_snoops[i];
          if (t != null) begin
            longint written = vkeep_write_before(env, t.addr, t.t_snoop, t.t_rsp);
            if (written > reference) reference = written;
          end
          if (env.model.now - reference > longint'(VkeepSnoopBound))
            vkeep_late.push_back($sformatf(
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
        end
        if (env.model.now - reference > vkeep_worst_snoop)
          vkeep_worst_snoop = env.model.now - reference;
        seen++;
      end
      env.wait_cycles(1);
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================
  static function automatic bit vkeep_alloc_read(d2h_req_opcode_e op);
    return op inside {D2hRdShared, D2hRdAny};
  endfunction

  // The read requests of one line inside a read's window, oldest first. A
  // line has one access at a time, so every request of it there is the read's.
  static function automatic void vkeep_fetches(tb_env env, line_addr_t line, eng_op op,
                                               ref pin_req fetches[$]);
    fetches.delete();
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.req.addr != line || !(r.req.opcode inside {D2hRdShared, D2hRdAny, D2hRdCurr})) continue;
      if (r.time_sent >= op.t_addr && r.time_sent <= op.t_end) fetches.push_back(r);
    end
  endfunction

  // Every RdShared after the first of a read's line needs a cause of the
  // model's list, and a RdCurr of the read needs a flush or the model's
  // finding that the read was its port's oldest line owed on R
  static function automatic void vkeep_check_read(tb_env env, eng_op op, ref int shown);
    line_addr_t lines[$];
    axi_resp_e  expected[line_addr_t];
    int         part = vkeep_part[op.port];
    vkeep_lines(op, lines);
    foreach (lines[j]) begin
      pin_req fetches[$];
      pin_req earlier = null;
      int     count = 0;
      vkeep_fetches(env, lines[j], op, fetches);
      expected[lines[j]] = AxiRespOkay;
      if (fetches.size() > 0) begin
        pin_req last = fetches[fetches.size()-1];
        if (op.alloc() && vkeep_alloc_read(
                last.req.opcode
            ) && last.go_seen && last.go_state == GoErr)
          expected[lines[j]] = AxiRespSlvErr;
      end
      if (!op.alloc()) continue;
      foreach (fetches[k]) begin
        pin_req   r = fetches[k];
        refetch_e cause;
        if (!vkeep_alloc_read(r.req.opcode)) begin
          if (!env.model.flushed_between(lines[j], part, op.t_addr, r.time_sent) && !r.owed_first)
            env.model.error($sformatf(
                            "%s, AR at %0d: RdCurr for line 0x%0h at %0d without a flush while an older line of the port was owed on R",
                            op.name(),
                            op.t_addr,
                            lines[j],
                            r.time_sent
                            ));
          earlier = r;
          continue;
        end
        count++;
        if (earlier == null) begin
          vkeep_first++;
          earlier = r;
          continue;
        end
        cause = env.model.refetch_cause(earlier, r, op.port, part);
        vkeep_causes[cause]++;
        if (cause == RefetchNone) begin
          vkeep_unexplained++;
          if (shown < VkeepShown)
            env.model.error($sformatf(
                            "%s, AR at %0d: line 0x%0h %s %0d at %0d follows %s at %0d (GO %s at %0d) with no cause between, expected 1 request, seen %0d",
                            op.name(),
                            op.t_addr,
                            lines[j],
                            r.req.opcode.name(),
                            count,
                            r.time_sent,
                            earlier.req.opcode.name(),
                            earlier.time_sent,
                            earlier.go_state.name(),
                            earlier.time_go,
                            fetches.size()
                            ));
          shown++;
        end
        earlier = r;
      end
    end
    foreach (op.rresp[n]) begin
      line_addr_t line = line_of(beat_addr(op.aw.addr, op.aw.len, op.aw.size, op.aw.burst, n));
      if (op.rresp[n] != expected[line])
        env.model.error($sformatf(
                        "%s, AR at %0d: beat %0d answered %s, expected %s",
                        op.name(),
                        op.t_addr,
                        n,
                        op.rresp[n].name(),
                        expected[line].name()
                        ));
    end
  endfunction

  // Completions of the other ports in each hold, and their longest waits
  static function automatic void vkeep_check_windows(tb_env env);
    foreach (vkeep_win_from[w]) begin
      longint from = vkeep_win_from[w];
      longint to = vkeep_win_to[w];
      string  text = "";
      for (int p = 0; p < env.ports.size(); p++) begin
        int     done = 0;
        longint worst = 0;
        eng_op  ops[$] = vkeep_done;
        foreach (vkeep_live[i]) ops.push_back(vkeep_live[i]);
        foreach (ops[i]) begin
          eng_op  op = ops[i];
          longint end_at = op.done ? op.t_end : Never;
          if (op.port != p || op.t_addr <= 0 || op.t_addr > to || end_at < from) continue;
          if (end_at <= to) done++;
          if (end_at != Never && end_at - op.t_addr > worst) worst = end_at - op.t_addr;
        end
        if (vkeep_win_held[w][p]) continue;
        text = {
          text, $sformatf(" p%0d%s:%0d/%0d", p, vkeep_win_must[w][p] ? "" : "~", done, worst)
        };
      end
      $display(
          "%s: hold %0d to %0d, accesses done / longest AR or AW to end, ~ where every way may be a held port's:%s",
          env.test_name, from, to, text);
    end
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================
  // Two partitions share one set of a bank. The seed chooses the way masks,
  // one way each, two ways each, the reset masks for both, or one way beside
  // the reset mask (seeds 1 to 4 modulo 4), and the held port. A build with
  // one partition uses the first mask alone. Each line has one access at a
  // time. The host answers at 5 to 200 cycles.
  //
  // The held port holds R in stretches of 300 to 3000 cycles, and in each
  // one sends a round: its oldest read's line held at the host behind a
  // snoop, and younger reads of the set, beyond its ways and return slots.
  // Then it holds R for good through the last traffic, and the other ports
  // finish before it is released.
  //
  // keep_own_set reads only. keep_cross_set adds a second port of the same
  // partition that holds R for good from the start with a round of its own.
  // keep_snoop_set adds snoops after GOs and on the set, and GO-I and GO-Err
  // on reads. keep_mixed_set adds writes, atomics, non-allocating reads and
  // flushes by address, of a partition and of everything.
  //
  // A line filled for a read is requested again for it only after a
  // non-cacheable answer, a snoop that took the line or a flush of it, an
  // atomic that took a kept way of the set, or a held R of the read's port,
  // and a RdCurr of an allocating read is sent only for its port's oldest
  // line owed on R (Interface Specification, section GO outcomes). Snoops
  // are answered within 40 cycles (section Limits). A port whose partition
  // keeps a way that no held port's line can take must finish while R stays
  // held. No bound is given for its wait, so each hold's waits are printed.
  static task automatic vkeep_run(tb_env env, int kind);
    int     seed = test_seed();
    int     variant = (seed - 1) % 4;
    int     bank = (seed + 2) % int'(NumBanks);
    int     set = (13 + 7 * seed) % int'(env.cfg.bank_sets);
    int     ports = env.ports.size();
    int     held = seed % ports;
    int     second = (held + 2) % ports;
    int     cycles = VkeepCycles;
    int     shown = 0;
    int     reads = 0;
    int     writes = 0;
    int     answered_i = 0;
    int     answered_err = 0;
    bit     drained;
    longint start;
    longint good_from;
    longint others_done;
    longint released;
    string  what;

    void'($value$plusargs("CYCLES=%d", cycles));
    vkeep_kind  = kind;
    vkeep_parts = (env.cfg.num_partitions >= 2) ? 2 : 1;
    case (variant)
      0: vkeep_mask = '{8'h01, 8'h10};
      1: vkeep_mask = '{8'h03, 8'h30};
      2: vkeep_mask = '{8'hff, 8'hff};
      default: vkeep_mask = '{8'h01, 8'hff};
    endcase
    if (second == held) second = (held + 1) % ports;

    env.cfg.valid_gap_max    = 2;
    env.cfg.ready_pct        = 100;
    env.cfg.d2h_init_credits = 64;
    env.cfg.fixed_latency    = 0;
    env.cfg.lat_min          = VkeepLatMin;
    env.cfg.lat_max          = VkeepLatMax;
    env.cfg.max_reads        = 32;
    if (kind >= VkeepSnoop) begin
      env.cfg.go_i_pct   = 8;
      env.cfg.go_err_pct = 5;
    end
    env.watchdog_limit = longint'(cycles) * 6 + longint'(VkeepGoodCycles) * 4 + 200000;
    env.hang_limit     = longint'(VkeepHoldMax) + longint'(VkeepGoodCycles) + longint'(VkeepDrainLimit) + 20000;
    start_up(env);

    // Partitions, masks, lines and roles
    for (int part = 0; part < vkeep_parts; part++) begin
      int lines = 2 * vkeep_ways(vkeep_mask[part]) + 6;
      env.set_way_mask(part, vkeep_mask[part]);
      vkeep_pool[part].delete();
      for (int k = 0; k < lines; k++)
      vkeep_pool[part].push_back(line_at(env, bank, set, (part == 0 ? VkeepTagA : VkeepTagB) + k));
    end
    foreach (env.ports[p]) begin
      vkeep_own[p].delete();
      if (p == held || (kind == VkeepCross && p == second))
        for (int k = 0; k < vkeep_ways(vkeep_mask[p%vkeep_parts]) + 6; k++)
        vkeep_own[p].push_back(line_at(env, bank, set, VkeepTagOwn + 20 * p + k));
      vkeep_part[p] = p % vkeep_parts;
      if (vkeep_parts > 1) env.set_port_part(p, vkeep_part[p]);
      vkeep_open[p]     = 0;
      vkeep_next_id[p]  = p;
      vkeep_held[p]     = 0;
      vkeep_gen[p]      = (p != held) && !(kind == VkeepCross && p == second);
      env.ports[p].hold_r = 0;
    end
    if (kind == VkeepMixed) vkeep_gen[held] = 1;
    env.wait_cycles(4);
    what = $sformatf(
        "bank %0d set %0d, masks 0x%02h%s, port %0d held%s",
        bank,
        set,
        vkeep_mask[0],
        vkeep_parts > 1 ? $sformatf(
            " and 0x%02h", vkeep_mask[1]
        ) : "",
        held,
        kind == VkeepCross ? $sformatf(
            ", port %0d held for good", second
        ) : ""
    );
    $display("%s: %s, host at %0d to %0d cycles", env.test_name, what, VkeepLatMin, VkeepLatMax);

    vkeep_busy.delete();
    vkeep_live.delete();
    vkeep_done.delete();
    vkeep_snoops.delete();
    vkeep_win_from.delete();
    vkeep_win_to.delete();
    vkeep_win_must.delete();
    vkeep_win_held.delete();
    vkeep_late.delete();
    vkeep_rounds      = 0;
    vkeep_first       = 0;
    vkeep_unexplained = 0;
    vkeep_worst_snoop = 0;
    foreach (vkeep_causes[c]) vkeep_causes[c] = 0;
    foreach (vkeep_after_go[k]) vkeep_after_go[k] = 0;
    start            = env.cycle;
    vkeep_on         = 1;
    vkeep_watch      = 1;
    vkeep_flush_busy = (kind == VkeepMixed);
    fork
      vkeep_traffic(env);
      vkeep_monitor(env);
    join_none
    if (kind >= VkeepSnoop)
      fork
        vkeep_snoop_loop(env);
      join_none
    if (kind == VkeepMixed)
      fork
        vkeep_flush_loop(env);
      join_none

    // Second port held for good
    if (kind == VkeepCross) begin
      vkeep_held[second]         = 1;
      env.ports[second].hold_r   = 1;
      vkeep_round(env, second);
    end

    // Stretches of the held port
    while (env.cycle - start < longint'(cycles)) begin
      vkeep_release(env, held);
      vkeep_held[held]       = 1;
      env.ports[held].hold_r = 1;
      vkeep_round(env, held);
      vkeep_window(env, int'(tb_rand::range(VkeepHoldMin, VkeepHoldMax)));
    end

    // Held for good through the last traffic, then the others finish
    vkeep_release(env, held);
    vkeep_held[held]       = 1;
    env.ports[held].hold_r = 1;
    vkeep_round(env, held);
    good_from = env.cycle;
    vkeep_window(env, VkeepGoodCycles);
    vkeep_on = 0;
    env.wait_cycles(2);
    drained = 0;
    others_done = env.cycle;
    while (env.cycle - good_from < longint'(VkeepGoodCycles) + longint'(VkeepDrainLimit)) begin
      bit open = 0;
      vkeep_retire();
      foreach (vkeep_live[i]) if (!vkeep_held[vkeep_live[i].port]) open = 1;
      if (!open) begin
        drained = 1;
        break;
      end
      env.wait_cycles(1);
    end
    others_done = env.cycle;
    $display(
        "[%0d] %s: other ports %s %0d cycles after the traffic stopped, port %0d holding R since %0d",
        env.cycle, env.test_name, drained ? "done" : "still open",
        others_done - good_from - longint'(VkeepGoodCycles), held, good_from);

    // Every finding is reported before the run stops
    env.cfg.max_errors = env.model.errors + 100;
    if (!drained) begin
      bit must = 0;
      int held_lines = vkeep_held_lines();
      foreach (vkeep_flush_to[k]) begin
        flush_cmd_e cmd = flush_cmd_e'(vkeep_flush_kind[k]);
        if (vkeep_flush_to[k] == Never)
          $display(
              "  %s of partition %0d, line 0x%0h, busy since %0d",
              cmd.name(),
              vkeep_flush_part[k],
              vkeep_flush_line[k],
              vkeep_flush_from[k]
          );
      end
      foreach (vkeep_live[i]) begin
        eng_op op = vkeep_live[i];
        if (vkeep_held[op.port]) continue;
        $display("  open %s since %0d", op.name(), op.t_addr);
        if (vkeep_must(op.port, held_lines)) must = 1;
      end
      if (must)
        env.model.error($sformatf(
                        "accesses of ports with a free way still open %0d cycles after the traffic stopped while port %0d held R",
                        VkeepDrainLimit,
                        held
                        ));
    end

    // Release, everything answered
    foreach (env.ports[p]) begin
      vkeep_held[p]       = 0;
      env.ports[p].hold_r = 0;
    end
    released = env.cycle;
    while (vkeep_flush_busy) env.wait_cycles(1);
    env.wait_quiet(VkeepDrainLimit);
    $display("[%0d] %s: every access done %0d cycles after R was released", env.cycle,
             env.test_name, env.cycle - released);
    env.wait_cycles(2);
    vkeep_watch = 0;
    vkeep_retire();
    if (vkeep_live.size() > 0)
      env.model.error($sformatf("%0d accesses open after the traffic drained", vkeep_live.size()));

    // Each access in its order of completion
    vkeep_done.sort() with (item.t_end);
    foreach (vkeep_done[i]) begin
      eng_op op = vkeep_done[i];
      if (op.is_write) begin
        writes++;
        if (op.bresp != AxiRespOkay)
          env.model.error($sformatf("%s: B %s, expected OKAY", op.name(), op.bresp.name()));
        continue;
      end
      reads++;
      vkeep_check_read(env, op, shown);
    end
    vkeep_check_windows(env);
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.time_sent < start || !vkeep_alloc_read(r.req.opcode)) continue;
      if (r.go_state == GoI) answered_i++;
      if (r.go_state == GoErr) answered_err++;
    end

    $display(
        "%s: %s; %0d reads, %0d writes, %0d rounds, %0d snoops (after a GO at 0 to %0d cycles: %0d), %0d flushes, %0d requests answered GO-I and %0d GO-Err",
        env.test_name, what, reads, writes, vkeep_rounds, vkeep_snoops.size(), VkeepAfterGoMax,
        vkeep_after_go.sum(), vkeep_flush_line.size(), answered_i, answered_err);
    $display(
        "%s: RdShared %0d RdCurr %0d; first requests %0d, after a non-cacheable answer %0d, after a snoop %0d, after a flush %0d, after an atomic of the set %0d, after a held R %0d, without a cause %0d; worst snoop answer %0d cycles",
        env.test_name, count_of(env, D2hRdShared), count_of(env, D2hRdCurr), vkeep_first,
        vkeep_causes[RefetchUncached], vkeep_causes[RefetchSnoop], vkeep_causes[RefetchFlush],
        vkeep_causes[RefetchAtomic], vkeep_causes[RefetchHeld], vkeep_causes[RefetchNone],
        vkeep_worst_snoop);
    foreach (vkeep_late[i]) $display("  late snoop answer: %s", vkeep_late[i]);
    if (vkeep_late.size() > 0)
      env.model.error($sformatf(
                      "%0d snoops answered after more than %0d cycles, worst %0d",
                      vkeep_late.size(),
                      VkeepSnoopBound,
                      vkeep_worst_snoop
                      ));
    if (vkeep_unexplained > 0)
      env.model.error($sformatf(
                      "%0d read requests of a line filled for the same read without a cause between",
                      vkeep_unexplained
                      ));

    // Nothing of the setting left out
    if (vkeep_rounds < 3) env.model.error($sformatf("only %0d rounds sent", vkeep_rounds));
    if (vkeep_first == 0) env.model.error("no read of the set missed");
    if (kind >= VkeepSnoop) begin
      if (answered_i == 0 || answered_err == 0)
        env.model.error($sformatf(
                        "%0d reads answered GO-I and %0d GO-Err, at least one of each expected",
                        answered_i,
                        answered_err
                        ));
      if (vkeep_after_go.sum() == 0) env.model.error("no snoop sent after a GO");
    end
    if (kind == VkeepMixed) begin
      if (writes == 0) env.model.error("no write of the set done");
      if (vkeep_flush_line.size() == 0) env.model.error("no flush done");
    end

    env.measure({env.test_name, "_snoop"}, real'(vkeep_worst_snoop));
    env.measure({env.test_name, "_unexplained"}, real'(vkeep_unexplained));
    env.measure({env.test_name, "_others_done"},
                real'(others_done - good_from - longint'(VkeepGoodCycles)));
    for (int part = 0; part < vkeep_parts; part++) env.set_way_mask(part, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_vkeep_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "keep_own_set":   vkeep_run(env, VkeepOwn);
      "keep_cross_set": vkeep_run(env, VkeepCross);
      "keep_snoop_set": vkeep_run(env, VkeepSnoop);
      "keep_mixed_set": vkeep_run(env, VkeepMixed);
      default:          found = 0;
    endcase
  endtask
