// -----------------------------------------------------------------------------
// tests_vfill.svh : crowded-set reads, fills, snoops and flushes
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int VfillCycles = 16000;
  localparam int VfillHoldCycles = 4000;
  localparam int VfillDrainLimit = 10000;
  localparam int VfillSnoopBound = 40;
  localparam int VfillSideSets = 8;
  localparam int VfillSideTags = 4;
  localparam int VfillSideLimit = 2;
  localparam int VfillSideProgress = 8;
  localparam int VfillContestProgress = 4;
  localparam int VfillMainTag = 5200;
  localparam int VfillSideTag = 5400;
  localparam int VfillIssuePct = 30;
  localparam int VfillSidePct = 10;
  localparam int VfillFlushGapMin = 300;
  localparam int VfillFlushGapMax = 900;
  localparam int VfillFlushesMin = 4;
  localparam int VfillAfterGoOffsets = 5;
  localparam int VfillReadsMin = 50;

  // Test kinds
  localparam int VfillReads = 0;
  localparam int VfillSnoops = 1;
  localparam int VfillWrites = 2;
  localparam int VfillMixed = 3;

  // R channel control of each port
  localparam int VfillStallRandom = 0;
  localparam int VfillStallHeld = 1;
  localparam int VfillStallReady = 2;

  // ===========================================================================
  // Run state
  // ===========================================================================
  static bit         vfill_on;
  static bit         vfill_shared;
  static bit         vfill_writes;
  static bit         vfill_flushes;
  static bit         vfill_flush_busy;
  static bit         vfill_watch;
  static line_addr_t vfill_pool[$];
  static line_addr_t vfill_side[$];
  static int         vfill_main_limit[MaxPorts];
  static bit         vfill_main_stop[MaxPorts];
  static bit         vfill_side_stop[MaxPorts];
  static int         vfill_stall_mode[MaxPorts];
  static int         vfill_stall_left[MaxPorts];
  static int         vfill_main_open[MaxPorts];
  static int         vfill_side_open[MaxPorts];
  static longint     vfill_main_done[MaxPorts];
  static longint     vfill_side_done[MaxPorts];
  static int         vfill_line_ops[line_addr_t];
  static int         vfill_line_writes[line_addr_t];
  static int         vfill_line_atomics[line_addr_t];
  static longint     vfill_sent[line_addr_t][$];
  static int         vfill_history_seen;
  static int         vfill_over;
  static eng_op      vfill_open[$];
  static bit         vfill_open_main[$];
  static eng_op      vfill_done[$];
  static eng_op      vfill_done_reads[$];
  static host_txn    vfill_snoops[$];
  static int         vfill_after_go[VfillAfterGoOffsets];
  static line_addr_t vfill_flush_line[$];
  static longint     vfill_flush_from[$];
  static longint     vfill_flush_to[$];
  static string      vfill_late[$];
  static longint     vfill_worst_snoop;
  static int         vfill_next_id[MaxPorts];

  // ===========================================================================
  // Helpers
  // ===========================================================================
  static function automatic logic [7:0] vfill_mask(int ways);
    case (ways)
      1:       return 8'h01;
      2:       return 8'h81;
      default: return 8'hff;
    endcase
  endfunction

  static function automatic line_addr_t vfill_line(eng_op op);
    return line_of(op.aw.addr);
  endfunction

  // An ID no open burst of the port uses, so no response waits on another
  static function automatic axi_id_t vfill_id(tb_env env, int port, int base);
    for (int k = 0; k < 64; k++) begin
      axi_id_t id = axi_id_t'(base + (vfill_next_id[port] + k) % 64);
      if (!env.ports[port].id_busy(id)) begin
        vfill_next_id[port] = (vfill_next_id[port] + k + 1) % 64;
        return id;
      end
    end
    return axi_id_t'(base);
  endfunction

  static function automatic bit vfill_port_on_line(int port, line_addr_t line);
    foreach (vfill_open[i])
    if (vfill_open[i].port == port && vfill_line(vfill_open[i]) == line) return 1;
    return 0;
  endfunction

  static function automatic int vfill_count(ref int counts[line_addr_t], input line_addr_t line);
    return counts.exists(line) ? counts[line] : 0;
  endfunction

  static function automatic bit vfill_line_free(line_addr_t line);
    return vfill_count(vfill_line_ops, line) == 0;
  endfunction

  static function automatic void vfill_add(ref int counts[line_addr_t], input line_addr_t line,
                                           input int step);
    counts[line] = vfill_count(counts, line) + step;
  endfunction

  static function automatic void vfill_track(eng_op op, bit main);
    line_addr_t line = vfill_line(op);
    vfill_open.push_back(op);
    vfill_open_main.push_back(main);
    vfill_add(vfill_line_ops, line, 1);
    if (op.is_write) vfill_add(vfill_line_writes, line, 1);
    if (op.is_atomic) vfill_add(vfill_line_atomics, line, 1);
    if (main) vfill_main_open[op.port]++;
    else vfill_side_open[op.port]++;
  endfunction

  static function automatic void vfill_retire();
    for (int i = vfill_open.size() - 1; i >= 0; i--) begin
      eng_op op = vfill_open[i];
      if (!op.done) continue;
      vfill_add(vfill_line_ops, vfill_line(op), -1);
      if (op.is_write) vfill_add(vfill_line_writes, vfill_line(op), -1);
      if (op.is_atomic) vfill_add(vfill_line_atomics, vfill_line(op), -1);
      if (vfill_open_main[i]) begin
        vfill_main_open[op.port]--;
        vfill_main_done[op.port]++;
        if (!op.is_write) vfill_done_reads.push_back(op);
      end else begin
        vfill_side_open[op.port]--;
        vfill_side_done[op.port]++;
      end
      vfill_done.push_back(op);
      vfill_open.delete(i);
      vfill_open_main.delete(i);
    end
  endfunction

  // ===========================================================================
  // Operations
  // ===========================================================================
  static function automatic mask_t vfill_partial_mask();
    mask_t mask = mask_t'(tb_rand::next()) & mask_t'(tb_rand::next() | 64'h00ff_00ff_00ff_00ff);
    if (mask == '0) mask = 64'h1 << tb_rand::below(64);
    if (mask == '1) mask[tb_rand::below(64)] = 1'b0;
    return mask;
  endfunction

  // An atomic goes only to bytes whose value the model holds alone, with no
  // write of the line open, and no write follows it until it is done, so the
  // model knows its old value before R. A read is sent in place of an atomic
  // that finds its bytes unsettled.
  static function automatic eng_op vfill_atomic(tb_env env, int port, line_addr_t line);
    eng_agent    agent = env.ports[port];
    int unsigned kind = tb_rand::below(4);
    int          size = int'(tb_rand::below(4));
    logic [5:0]  atop;
    int unsigned offset;
    eng_op       op;
    line_t       value;
    case (kind)
      0: atop = {2'b10, 1'(tb_rand::below(2)), 3'(tb_rand::below(8))};
      1: atop = 6'b110000;
      2: begin
        atop = 6'b110001;
        size = 1 + int'(tb_rand::below(5));
      end
      default: atop = {2'b01, 1'(tb_rand::below(2)), 3'(tb_rand::below(8))};
    endcase
    offset = tb_rand::below(64 >> size) << size;
    op = agent.atomic(paddr_of(line) + PaddrWidth'(offset), atop, size,
                      tb_rand::chance(50) ? 128'(tb_rand::below(4)) : {tb_rand::next(), tb_rand::next()},
                      {tb_rand::next(), tb_rand::next()}, vfill_id(env, port, 'h80));
    if (!env.model.current(line, value, op.amo_bytes())) return agent.read_line(line, 1, op.aw.id);
    return op;
  endfunction

  // kind: 0 read, 1 partial write, 2 full-line write, 3 atomic
  static function automatic eng_op vfill_make(tb_env env, int port, line_addr_t line, int kind);
    eng_agent agent = env.ports[port];
    case (kind)
      0: return agent.read_line(line, 1, vfill_id(env, port, 0));
      1: return agent.write_bytes(line, tb_rand::line(), vfill_partial_mask(), 1,
                                  vfill_id(env, port, 0));
      2: return agent.write_bytes(line, tb_rand::line(), '1, 1, vfill_id(env, port, 0));
      default: return vfill_atomic(env, port, line);
    endcase
  endfunction

  static function automatic int vfill_pick_kind(int read_pct, int partial_pct, int full_pct);
    int unsigned pick = tb_rand::below(100);
    if (!vfill_writes || pick < read_pct) return 0;
    if (pick < read_pct + partial_pct) return 1;
    if (pick < read_pct + partial_pct + full_pct) return 2;
    return 3;
  endfunction

  // One operation on a free line of the crowded set, so every read's line is
  // its own from AR to its last beat
  static function automatic void vfill_issue_alone(tb_env env, int port);
    line_addr_t free_lines[$];
    line_addr_t line;
    eng_op      op;
    foreach (vfill_pool[i]) if (vfill_line_free(vfill_pool[i])) free_lines.push_back(vfill_pool[i]);
    if (free_lines.size() == 0) return;
    line = free_lines[tb_rand::below(free_lines.size())];
    op = vfill_make(env, port, line, vfill_pick_kind(55, 25, 5));
    env.ports[port].push(op);
    vfill_track(op, 1);
  endfunction

  // A primary and up to two accesses of other ports to the same line a few
  // cycles later, which merge while the tracker waits for the host
  static function automatic void vfill_issue_group(tb_env env, int port);
    line_addr_t line = vfill_pool[tb_rand::below(vfill_pool.size())];
    int         followers = tb_rand::chance(70) ? int'(tb_rand::range(1, 2)) : 0;
    int         delay = 0;
    int         kind = vfill_pick_kind(45, 20, 10);
    eng_op      op;
    if (vfill_port_on_line(port, line)) return;
    if (vfill_count(vfill_line_atomics, line) > 0) kind = 0;
    else if (kind == 3 && vfill_count(vfill_line_writes, line) > 0) kind = 1;
    op = vfill_make(env, port, line, kind);
    env.ports[port].push(op);
    vfill_track(op, 1);
    for (int k = 0; k < followers; k++) begin
      int other = int'(tb_rand::below(env.ports.size()));
      if (other == port || vfill_main_stop[other] || vfill_port_on_line(
              other, line
          ) || vfill_main_open[other] >= vfill_main_limit[other])
        continue;
      kind = vfill_pick_kind(60, 40, 0);
      if (vfill_count(vfill_line_atomics, line) > 0) kind = 0;
      op = vfill_make(env, other, line, kind);
      env.ports[other].push(op);
      delay += int'(tb_rand::range(0, 6));
      op.delay = delay;
      vfill_track(op, 1);
    end
  endfunction

  static function automatic void vfill_issue_side(tb_env env, int port);
    line_addr_t line = vfill_side[tb_rand::below(vfill_side.size())];
    eng_op      op;
    if (vfill_port_on_line(port, line)) return;
    op = env.ports[port].read_line(line, 1, vfill_id(env, port, 'h40));
    env.ports[port].push(op);
    vfill_track(op, 0);
  endfunction

  // ===========================================================================
  // Background processes
  // ===========================================================================
  static task automatic vfill_traffic(tb_env env);
    while (vfill_on) begin
      vfill_scan_requests(env);
      vfill_retire();
      foreach (env.ports[p]) begin
        if (!vfill_main_stop[p] && vfill_main_open[p] < vfill_main_limit[p] && tb_rand::chance(
                VfillIssuePct
            )) begin
          if (vfill_shared) vfill_issue_group(env, p);
          else vfill_issue_alone(env, p);
        end
        if (!vfill_side_stop[p] && vfill_side_open[p] < VfillSideLimit && tb_rand::chance(
                VfillSidePct
            ))
          vfill_issue_side(env, p);
      end
      env.wait_cycles(1);
    end
  endtask

  // R held for stretches of tens to over a thousand cycles, then released
  static task automatic vfill_stalls(tb_env env);
    while (vfill_on) begin
      foreach (env.ports[p]) begin
        case (vfill_stall_mode[p])
          VfillStallHeld:  env.ports[p].hold_r = 1;
          VfillStallReady: env.ports[p].hold_r = 0;
          default:
          if (vfill_stall_left[p] > 0) begin
            vfill_stall_left[p]--;
          end else if (env.ports[p].hold_r) begin
            env.ports[p].hold_r = 0;
            vfill_stall_left[p] = int'(tb_rand::range(20, 400));
          end else begin
            env.ports[p].hold_r = 1;
            vfill_stall_left[p] = tb_rand::chance(30) ? int'(tb_rand::range(300, 1500)) :
                int'(tb_rand::range(10, 120));
          end
        endcase
      end
      env.wait_cycles(1);
    end
    foreach (env.ports[p]) env.ports[p].hold_r = 0;
  endtask

  // Snoops after a GO at offsets 0 to 4, and snoops queued behind the host's
  // own work on a line of the set, half of them on a line with an access open
  static task automatic vfill_snoop_loop(tb_env env);
    h2d_snp_opcode_e ops[3] = '{SnpData, SnpInv, SnpCur};
    longint          arm_at = env.cycle + 20;
    longint          queue_at = env.cycle + 40;
    int              delay = 0;
    while (vfill_on) begin
      if (env.host.snoop_after_go_txn != null) begin
        vfill_snoops.push_back(env.host.snoop_after_go_txn);
        vfill_after_go[delay]++;
        env.host.snoop_after_go_txn = null;
        arm_at = env.cycle + longint'(tb_rand::range(5, 60));
      end
      if (!env.host.snoop_after_go && env.cycle >= arm_at) begin
        delay = int'(tb_rand::below(VfillAfterGoOffsets));
        env.host.snoop_after_go_op     = ops[tb_rand::below(3)];
        env.host.snoop_after_go_states = 5'b01110;
        env.host.snoop_after_go_delay  = delay;
        env.host.snoop_after_go_txn    = null;
        env.host.snoop_after_go        = 1;
        arm_at                         = Never;
      end
      if (env.cycle >= queue_at) begin
        line_addr_t line = vfill_pool[tb_rand::below(vfill_pool.size())];
        if (tb_rand::chance(50) && vfill_open.size() > 0) begin
          int pick = int'(tb_rand::below(vfill_open.size()));
          if (vfill_open_main[pick]) line = vfill_line(vfill_open[pick]);
        end
        vfill_snoops.push_back(env.host.snoop(line, ops[tb_rand::below(3)]));
        queue_at = env.cycle + longint'(tb_rand::range(20, 150));
      end
      env.wait_cycles(1);
    end
    env.host.snoop_after_go = 0;
  endtask

  // Flushes by address one at a time, most of them on a line with a read open
  static task automatic vfill_flush_loop(tb_env env);
    longint last_busy;
    longint done_at;
    while (vfill_on) begin
      line_addr_t line = vfill_pool[tb_rand::below(vfill_pool.size())];
      longint     from;
      int         flushes;
      env.wait_cycles(int'(tb_rand::range(VfillFlushGapMin, VfillFlushGapMax)));
      if (!vfill_on) break;
      if (tb_rand::chance(70))
        foreach (vfill_open[i])
        if (vfill_open_main[i] && !vfill_open[i].is_write) begin
          line = vfill_line(vfill_open[i]);
          if (tb_rand::chance(50)) break;
        end
      from = env.cycle;
      vfill_flush_line.push_back(line);
      vfill_flush_from.push_back(from);
      vfill_flush_to.push_back(Never);
      env.start_flush(FlushAddr, 0, line);
      env.wait_flush(last_busy, done_at);
      vfill_flush_to[vfill_flush_to.size()-1] = done_at;
      flushes = reqs_on(env, line, from, D2hClFlush);
      if (flushes != 1)
        env.model.error($sformatf(
                        "flush of line 0x%0h from %0d to %0d: %0d CLFlush, expected one",
                        line,
                        from,
                        done_at,
                        flushes
                        ));
    end
    vfill_flush_busy = 0;
  endtask

  // B of a write or atomic of the line whose tracker had its GO before the
  // snoop, when the answer followed it. The model measures a snoop from its
  // H2D Req when the fill came first, but the snoop then still waits for
  // such a write, and the Limits count from that write.
  static function automatic longint vfill_write_before(tb_env env, line_addr_t line,
                                                       longint snooped, longint answered);
    longint latest = -1;
    eng_op  ops[$] = vfill_done;
    foreach (vfill_open[i]) ops.push_back(vfill_open[i]);
    foreach (ops[i]) begin
      eng_op op = ops[i];
      bit    granted = 0;
      if (!op.is_write || !op.done || vfill_line(op) != line) continue;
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

  // Every snoop answer later than the bound, with its line and cycles
  static task automatic vfill_monitor(tb_env env);
    int seen = 0;
    while (vfill_watch) begin
      while (seen < env.model.snoop_latency.size()) begin
        longint latency = env.model.snoop_latency[seen];
        if (latency > vfill_worst_snoop && latency <= longint'(VfillSnoopBound))
          vfill_worst_snoop = latency;
        if (latency > longint'(VfillSnoopBound)) begin
          longint  reference = env.model.now - latency;
          host_txn t = null;
          string   what;
          foreach (vfill_snoops[i])
          if (vfill_snoops[i].got_rsp && vfill_snoops[i].t_rsp == env.model.now)
            t = vfill_snoops[i];
          if (t != null) begin
            longint written = vfill_write_before(env, t.addr, t.t_snoop, t.t_rsp);
            if (written > reference) reference = written;
          end
          what = $sformatf(
              "answer at %0d, %0d cycles after its reference at %0d",
              env.model.now,
              env.model.now - reference,
              reference
          );
          if (t != null)
            what = $sformatf(
                "%s line 0x%0h, H2D Req at %0d, %s", t.snp_op.name(), t.addr, t.t_snoop, what
            );
          if (env.model.now - reference > vfill_worst_snoop)
            vfill_worst_snoop = env.model.now - reference;
          if (env.model.now - reference > longint'(VfillSnoopBound)) begin
            vfill_late.push_back(what);
            $display("[%0d] %s: late snoop: %s", env.cycle, env.test_name, what);
          end else begin
            $display("[%0d] %s: snoop after a pending write: %s", env.cycle, env.test_name, what);
          end
        end
        seen++;
      end
      env.wait_cycles(1);
    end
  endtask

  // ===========================================================================
  // One engine holding R
  // ===========================================================================
  // The held port keeps its reads of the set open while R stays low. Side
  // ports first finish their accesses of the set and then read only other
  // sets of the bank, which the held port leaves alone meanwhile, so nothing
  // of theirs waits on the held port's lines and each must keep completing.
  // Contest ports pause until the held port has an access of the set open,
  // then go on with the set, and are held to progress only when the held
  // port cannot keep every allowed way.
  static task automatic vfill_long_hold(tb_env env, int held, bit side[MaxPorts], int ways);
    longint side_before[MaxPorts];
    longint main_before[MaxPorts];
    longint start = env.cycle;
    bit     contest_check = vfill_main_limit[held] < ways;

    foreach (env.ports[p]) begin
      vfill_main_stop[p]  = (p != held);
      vfill_side_stop[p]  = (p == held);
      vfill_stall_mode[p] = VfillStallReady;
    end
    while (env.cycle - start < longint'(VfillDrainLimit)) begin
      bit drained = vfill_side_open[held] == 0 && vfill_main_open[held] > 0;
      foreach (env.ports[p]) if (side[p] && vfill_main_open[p] > 0) drained = 0;
      if (drained) break;
      env.wait_cycles(1);
    end
    if (vfill_side_open[held] > 0)
      env.model.error($sformatf(
                      "port %0d: %0d reads of other sets still open after %0d cycles of draining",
                      held,
                      vfill_side_open[held],
                      VfillDrainLimit
                      ));
    foreach (env.ports[p])
      if (side[p] && vfill_main_open[p] > 0)
        env.model.error($sformatf(
                        "port %0d: %0d accesses of the set still open after %0d cycles of draining",
                        p,
                        vfill_main_open[p],
                        VfillDrainLimit
                        ));

    foreach (env.ports[p]) begin
      vfill_main_stop[p]  = side[p];
      vfill_stall_mode[p] = (p == held) ? VfillStallHeld : VfillStallReady;
      side_before[p]      = vfill_side_done[p];
      main_before[p]      = vfill_main_done[p];
    end
    start = env.cycle;
    $display("[%0d] %s: port %0d holds R for %0d cycles with %0d accesses of the set open",
             env.cycle, env.test_name, held, VfillHoldCycles, vfill_main_open[held]);
    if (vfill_main_open[held] == 0)
      env.model.error($sformatf("port %0d: no access of the set open as its hold began", held));
    env.wait_cycles(VfillHoldCycles);

    foreach (env.ports[p]) begin
      longint side_count = vfill_side_done[p] - side_before[p];
      longint main_count = vfill_main_done[p] - main_before[p];
      if (p == held) continue;
      $display("  port %0d %s: %0d reads of other sets and %0d accesses of the set done", p,
               side[p] ? "side" : "contest", side_count, main_count);
      if (side[p] && side_count < longint'(VfillSideProgress))
        env.model.error($sformatf(
                        "port %0d: %0d reads of other sets done in the %0d cycles that port %0d held R, at least %0d expected",
                        p,
                        side_count,
                        VfillHoldCycles,
                        held,
                        VfillSideProgress
                        ));
      if (!side[p] && contest_check && main_count < longint'(VfillContestProgress))
        env.model.error($sformatf(
                        "port %0d: %0d accesses of the set done in the %0d cycles that port %0d held R with %0d of %0d ways at most, at least %0d expected",
                        p,
                        main_count,
                        VfillHoldCycles,
                        held,
                        vfill_main_limit[held],
                        ways,
                        VfillContestProgress
                        ));
    end
    foreach (env.ports[p]) begin
      vfill_main_stop[p]  = 0;
      vfill_side_stop[p]  = 0;
      vfill_stall_mode[p] = VfillStallRandom;
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================
  // A read that is not a hit sends one read request, and each further one
  // needs a cause of the reference model's list since the one before. The
  // window is the read's own, because no other access uses its line meanwhile.
  static function automatic void vfill_fetches(tb_env env, eng_op op, longint last_cycle,
                                               ref pin_req fetches[$]);
    line_addr_t line = vfill_line(op);
    fetches.delete();
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.req.addr != line || !(r.req.opcode inside {D2hRdShared, D2hRdAny, D2hRdCurr})) continue;
      if (r.time_sent >= op.t_addr && r.time_sent <= last_cycle) fetches.push_back(r);
    end
  endfunction

  static function automatic void vfill_check_fetch(tb_env env, eng_op op, pin_req r);
    pin_req   fetches[$];
    pin_req   earlier;
    refetch_e cause;
    vfill_fetches(env, op, r.time_sent, fetches);
    if (fetches.size() < 2) return;
    earlier = fetches[fetches.size()-2];
    cause   = env.model.refetch_cause(earlier, r, op.port, 0);
    if (cause != RefetchNone) return;
    vfill_over++;
    env.model.error($sformatf(
                    "%s line 0x%0h, AR at %0d: %s %0d at %0d follows %s at %0d (GO %s at %0d) with no cause between, expected 1 request",
                    op.name(),
                    r.req.addr,
                    op.t_addr,
                    r.req.opcode.name(),
                    fetches.size(),
                    r.time_sent,
                    earlier.req.opcode.name(),
                    earlier.time_sent,
                    earlier.go_state.name(),
                    earlier.time_go
                    ));
  endfunction

  // Each new read request is held at once against the open reads of its line
  static function automatic void vfill_scan_requests(tb_env env);
    while (vfill_history_seen < env.model.req_history.size()) begin
      pin_req r = env.model.req_history[vfill_history_seen];
      vfill_history_seen++;
      if (!(r.req.opcode inside {D2hRdShared, D2hRdAny, D2hRdCurr})) continue;
      if (r.req.opcode == D2hRdShared) vfill_sent[r.req.addr].push_back(r.time_sent);
      if (vfill_shared) continue;
      foreach (vfill_open[i])
      if (vfill_open_main[i] && !vfill_open[i].is_write && vfill_open[i].t_addr > 0 && vfill_line(
              vfill_open[i]
          ) == r.req.addr)
        vfill_check_fetch(env, vfill_open[i], r);
    end
  endfunction

  // Most RdShared sent for one read of the set
  static function automatic int vfill_most_fetches(tb_env env);
    int worst = 0;
    foreach (vfill_done_reads[i]) begin
      eng_op      op = vfill_done_reads[i];
      line_addr_t line = vfill_line(op);
      int         fetches = 0;
      if (vfill_sent.exists(line))
        foreach (vfill_sent[line][k])
        if (vfill_sent[line][k] >= op.t_addr && vfill_sent[line][k] <= op.t_end) fetches++;
      if (fetches > worst) worst = fetches;
    end
    return worst;
  endfunction

  static function automatic void vfill_check_responses(tb_env env);
    int failed = 0;
    foreach (vfill_done[i]) begin
      eng_op op = vfill_done[i];
      bit    okay = op.is_write ? op.bresp == AxiRespOkay : 1;
      foreach (op.rresp[n]) if (op.rresp[n] != AxiRespOkay) okay = 0;
      if (okay) continue;
      failed++;
      if (failed <= 8) env.model.error($sformatf("%s answered with an error", op.name()));
    end
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================
  // The seed chooses the allowed ways of partition 0 (1, 2 and 8 for seeds
  // 1, 2 and 3, and so on) and the host, at a fixed 17 to 30 cycles for seeds
  // 1 to 3 modulo 6 and at 5 to 60 cycles otherwise. Every port reads lines
  // of one set, more of them than its allowed ways, and a few lines of other
  // sets of the same bank. R is held at random, and halfway through one port
  // holds it for VfillHoldCycles. B stays ready, because the model takes a
  // snoop's pending write as done at its B. +CYCLES sets the traffic cycles.
  //
  // fill_set_stall reads only, each line used by one access at a time, and
  // holds every read to one read request unless a cause of the reference
  // model lies between two of them, a held R in these runs. fill_set_flush
  // adds writes, atomics and flushes by address, which may be such causes
  // too. fill_set_snoop lets the ports meet on lines, so
  // that requests merge, and snoops them at random and after GOs.
  // fill_set_mixed is fill_set_snoop with the flushes.
  static task automatic vfill_run(tb_env env, int kind);
    int         seed = test_seed();
    int         variant = (seed - 1) % 6;
    int         ways = (variant % 3 == 0) ? 1 : (variant % 3 == 1 ? 2 : int'(NumWays));
    bit         fixed = variant < 3;
    int         ports = env.ports.size();
    int         held = seed % ports;
    int         bank = seed % int'(NumBanks);
    int         set = (7 + 3 * seed) % int'(env.cfg.bank_sets);
    int         pool = 2 * ways + 2;
    int         limit = fill_ceil(pool, ports) + 1;
    int         cycles = VfillCycles;
    int         others = 0;
    int         worst_fetches = 0;
    bit         side[MaxPorts];
    longint     worst_snoop;
    string      what;

    void'($value$plusargs("CYCLES=%d", cycles));
    vfill_shared  = kind inside {VfillSnoops, VfillMixed};
    vfill_writes  = kind != VfillReads;
    vfill_flushes = kind inside {VfillWrites, VfillMixed};
    if (limit < 2) limit = 2;
    what = $sformatf(
        "%0d of %0d ways, %0d lines of bank %0d set %0d, host %s, port %0d held",
        ways,
        NumWays,
        pool,
        bank,
        set,
        fixed ? $sformatf(
            "at %0d cycles", 17 + seed % 14
        ) : "at 5 to 60 cycles",
        held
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

    // Lines, limits and roles
    vfill_pool.delete();
    vfill_side.delete();
    for (int k = 0; k < pool; k++) vfill_pool.push_back(line_at(env, bank, set, VfillMainTag + k));
    for (int s = 1; s <= VfillSideSets; s++)
      for (int t = 0; t < VfillSideTags; t++)
        vfill_side.push_back(line_at(
                             env, bank, (set + s) % int'(env.cfg.bank_sets), VfillSideTag + t));
    for (int p = 0; p < ports; p++) begin
      vfill_main_limit[p] = limit;
      vfill_main_stop[p]  = 0;
      vfill_side_stop[p]  = 0;
      vfill_stall_mode[p] = VfillStallRandom;
      side[p]             = 0;
      if (p == held) continue;
      side[p] = (ports >= 4) ? (others >= (ports - 1) / 2) : (seed % 2 == 0);
      others++;
    end

    vfill_on         = 1;
    vfill_watch      = 1;
    vfill_flush_busy = vfill_flushes;
    fork
      vfill_traffic(env);
      vfill_stalls(env);
      vfill_monitor(env);
    join_none
    if (vfill_shared)
      fork
        vfill_snoop_loop(env);
      join_none
    if (vfill_flushes)
      fork
        vfill_flush_loop(env);
      join_none

    env.wait_cycles(cycles / 2);
    vfill_long_hold(env, held, side, ways);
    env.wait_cycles(cycles / 2);

    // Everything answered once the generators stop
    vfill_on = 0;
    env.wait_cycles(2);
    while (vfill_flush_busy) env.wait_cycles(1);
    foreach (env.ports[p]) env.ports[p].hold_r = 0;
    env.wait_quiet();
    env.wait_cycles(2);
    vfill_watch = 0;
    vfill_scan_requests(env);
    vfill_retire();
    if (vfill_open.size() > 0)
      env.model.error($sformatf("%0d accesses open after the traffic drained", vfill_open.size()));

    // Results
    vfill_check_responses(env);
    if (!vfill_shared) worst_fetches = vfill_most_fetches(env);
    worst_snoop = vfill_worst_snoop;
    $display(
        "%s: %s; %0d accesses, %0d reads of the set, most RdShared for one read %0d, %0d snoops (after a GO %0d %0d %0d %0d %0d), worst snoop answer %0d cycles, %0d merges, %0d flushes",
        env.test_name, what, vfill_done.size(), vfill_done_reads.size(), worst_fetches,
        vfill_snoops.size(), vfill_after_go[0], vfill_after_go[1], vfill_after_go[2],
        vfill_after_go[3], vfill_after_go[4], worst_snoop, env.model.merges,
        vfill_flush_line.size());
    foreach (vfill_late[i]) $display("  late snoop answer: %s", vfill_late[i]);
    if (vfill_late.size() > 0)
      env.model.error($sformatf(
                      "%0d snoops answered after more than %0d cycles, worst %0d",
                      vfill_late.size(),
                      VfillSnoopBound,
                      worst_snoop
                      ));
    if (vfill_over > 0)
      env.model.error(
          $sformatf("%0d read requests of the set without a cause since the one before", vfill_over
          ));
    if (vfill_done_reads.size() < VfillReadsMin)
      env.model.error($sformatf(
                      "only %0d reads of the set done, at least %0d expected",
                      vfill_done_reads.size(),
                      VfillReadsMin
                      ));
    if (vfill_shared) begin
      if (env.model.merges == 0) env.model.error("no request merged into a tracker");
      for (int k = 0; k < VfillAfterGoOffsets; k++)
      if (vfill_after_go[k] == 0)
        env.model.error($sformatf("no snoop sent %0d cycles after a GO", k));
    end
    if (vfill_flushes && vfill_flush_line.size() < VfillFlushesMin)
      env.model.error($sformatf(
                      "only %0d flushes by address done, at least %0d expected",
                      vfill_flush_line.size(),
                      VfillFlushesMin
                      ));

    env.measure({env.test_name, "_snoop"}, real'(worst_snoop));
    env.measure({env.test_name, "_fetches"}, real'(worst_fetches));
    env.set_way_mask(0, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_vfill_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "fill_set_stall":  vfill_run(env, VfillReads);
      "fill_set_snoop":  vfill_run(env, VfillSnoops);
      "fill_set_flush":  vfill_run(env, VfillWrites);
      "fill_set_mixed":  vfill_run(env, VfillMixed);
      default:           found = 0;
    endcase
  endtask
