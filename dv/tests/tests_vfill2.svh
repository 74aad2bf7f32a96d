// -----------------------------------------------------------------------------
// tests_vfill2.svh : crowded-set reads of two partitions under way masks
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int PsetCycles = 12000;
  localparam int PsetTagA = 6100;
  localparam int PsetTagB = 6300;
  localparam int PsetIssuePct = 25;
  localparam int PsetLimitMax = 4;
  localparam int PsetReadsMin = 60;
  localparam int PsetSnoopGapMin = 40;
  localparam int PsetSnoopGapMax = 250;
  localparam int PsetHoldGapMin = 800;
  localparam int PsetHoldGapMax = 2500;
  localparam int PsetHoldMin = 150;
  localparam int PsetHoldMax = 1200;
  localparam int PsetLatMin = 5;
  localparam int PsetLatMax = 200;
  localparam int PsetShown = 8;

  // Test kinds
  localparam int PsetReads = 0;
  localparam int PsetMixed = 1;
  localparam int PsetGo = 2;
  localparam int PsetCredits = 3;

  // Operation kinds
  localparam int PsetOpRead = 0;
  localparam int PsetOpReadCurrent = 1;
  localparam int PsetOpPartial = 2;
  localparam int PsetOpFull = 3;
  localparam int PsetOpWriteUncached = 4;

  // ===========================================================================
  // Run state
  // ===========================================================================
  static bit         pset_on;
  static int         pset_kind;
  static int         pset_parts;
  static int         pset_part[MaxPorts];
  static int         pset_limit[MaxPorts];
  static int         pset_open[MaxPorts];
  static int         pset_next_id[MaxPorts];
  static line_addr_t pset_pool[2][$];
  static bit         pset_busy[line_addr_t];
  static bit         pset_uncached[line_addr_t];
  static eng_op      pset_live[$];
  static eng_op      pset_done[$];
  static host_txn    pset_snoops[$];
  static int         pset_holds;
  static int         pset_cause[RefetchCauses];
  static int         pset_curr;
  static int         pset_first;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  static function automatic logic [7:0] pset_mask(int ways, int first);
    logic [7:0] mask = (ways == 1) ? 8'h01 : 8'h03;
    return mask << first;
  endfunction

  static function automatic line_addr_t pset_line(eng_op op);
    return line_of(op.aw.addr);
  endfunction

  static function automatic axi_id_t pset_id(tb_env env, int port);
    for (int k = 0; k < 32; k++) begin
      axi_id_t id = axi_id_t'('h40 + (pset_next_id[port] + k) % 32);
      if (!env.ports[port].id_busy(id)) begin
        pset_next_id[port] = (pset_next_id[port] + k + 1) % 32;
        return id;
      end
    end
    return axi_id_t'('h40);
  endfunction

  static function automatic bit pset_read_kind(d2h_req_opcode_e op);
    return op inside {D2hRdShared, D2hRdAny, D2hRdCurr};
  endfunction

  static function automatic bit pset_noncacheable(pin_req r);
    return r.req.opcode == D2hRdCurr || (r.go_seen && r.go_state inside {GoI, GoErr});
  endfunction

  static function automatic int pset_pick_kind();
    int unsigned pick = tb_rand::below(100);
    if (pset_kind == PsetReads || pick < 55) return PsetOpRead;
    if (pick < 70) return PsetOpReadCurrent;
    if (pick < 82) return PsetOpPartial;
    if (pick < 91) return PsetOpFull;
    return PsetOpWriteUncached;
  endfunction

  static function automatic eng_op pset_make(tb_env env, int port, line_addr_t line, int kind);
    eng_agent agent = env.ports[port];
    axi_id_t  id = pset_id(env, port);
    case (kind)
      PsetOpRead:        return agent.read_line(line, 1, id);
      PsetOpReadCurrent: return agent.read_line(line, 0, id);
      PsetOpPartial:     return agent.write_bytes(line, tb_rand::line(), vfill_partial_mask(), 1, id);
      PsetOpFull:        return agent.write_bytes(line, tb_rand::line(), '1, 1, id);
      default:
      return agent.write_bytes(line, tb_rand::line(),
                               tb_rand::chance(50) ? '1 : vfill_partial_mask(), 0, id);
    endcase
  endfunction

  // One access of a free line of the port's partition, so that every access
  // has its line to itself from its address handshake to its response
  static function automatic void pset_issue(tb_env env, int port);
    line_addr_t free_lines[$];
    line_addr_t line;
    eng_op      op;
    foreach (pset_pool[pset_part[port]][i]) begin
      line_addr_t candidate = pset_pool[pset_part[port]][i];
      if (!pset_busy.exists(candidate)) free_lines.push_back(candidate);
    end
    if (free_lines.size() == 0) return;
    line = free_lines[tb_rand::below(free_lines.size())];
    op = pset_make(env, port, line, pset_pick_kind());
    env.ports[port].push(op);
    pset_busy[line] = 1;
    pset_open[port]++;
    pset_live.push_back(op);
  endfunction

  static function automatic void pset_retire();
    for (int i = pset_live.size() - 1; i >= 0; i--) begin
      eng_op op = pset_live[i];
      if (!op.done) continue;
      pset_busy.delete(pset_line(op));
      pset_open[op.port]--;
      pset_done.push_back(op);
      pset_live.delete(i);
    end
  endfunction

  // ===========================================================================
  // Background processes
  // ===========================================================================
  static task automatic pset_traffic(tb_env env);
    while (pset_on) begin
      pset_retire();
      foreach (env.ports[p])
      if (pset_open[p] < pset_limit[p] && tb_rand::chance(PsetIssuePct)) pset_issue(env, p);
      env.wait_cycles(1);
    end
  endtask

  // R held for stretches of ten to a few hundred cycles
  static task automatic pset_stalls(tb_env env);
    int left[MaxPorts];
    foreach (env.ports[p]) left[p] = int'(tb_rand::range(20, 300));
    while (pset_on) begin
      foreach (env.ports[p]) begin
        if (left[p] > 0) begin
          left[p]--;
        end else begin
          env.ports[p].hold_r = !env.ports[p].hold_r;
          left[p] = env.ports[p].hold_r ? int'(tb_rand::range(10, 350)) :
              int'(tb_rand::range(20, 400));
        end
      end
      env.wait_cycles(1);
    end
    foreach (env.ports[p]) env.ports[p].hold_r = 0;
  endtask

  // Snoops queued behind the host's work on a line of the set, most of them
  // on a line with an access open, and snoops right after a GO
  static task automatic pset_snoop_loop(tb_env env);
    h2d_snp_opcode_e ops[3] = '{SnpData, SnpInv, SnpCur};
    longint          queue_at = env.cycle + 50;
    longint          arm_at = env.cycle + 30;
    while (pset_on) begin
      if (env.host.snoop_after_go_txn != null) begin
        pset_snoops.push_back(env.host.snoop_after_go_txn);
        env.host.snoop_after_go_txn = null;
        arm_at = env.cycle + longint'(tb_rand::range(20, 200));
      end
      if (!env.host.snoop_after_go && env.cycle >= arm_at) begin
        env.host.snoop_after_go_op     = ops[tb_rand::below(3)];
        env.host.snoop_after_go_states = 5'b01110;
        env.host.snoop_after_go_delay  = tb_rand::below(5);
        env.host.snoop_after_go        = 1;
        arm_at                         = Never;
      end
      if (env.cycle >= queue_at) begin
        int         part = int'(tb_rand::below(pset_parts));
        line_addr_t line = pset_pool[part][tb_rand::below(pset_pool[part].size())];
        if (tb_rand::chance(70) && pset_live.size() > 0)
          line = pset_line(pset_live[tb_rand::below(pset_live.size())]);
        pset_snoops.push_back(env.host.snoop(line, ops[tb_rand::below(3)]));
        queue_at = env.cycle + longint'(tb_rand::range(PsetSnoopGapMin, PsetSnoopGapMax));
      end
      env.wait_cycles(1);
    end
    env.host.snoop_after_go = 0;
    if (env.host.snoop_after_go_txn != null) pset_snoops.push_back(env.host.snoop_after_go_txn);
    env.host.snoop_after_go_txn = null;
  endtask

  // D2H Req credits withheld for a while, and now and then the D2H Data
  // credits with them
  static task automatic pset_credit_loop(tb_env env);
    while (pset_on) begin
      int  gap = int'(tb_rand::range(PsetHoldGapMin, PsetHoldGapMax));
      int  span = int'(tb_rand::range(PsetHoldMin, PsetHoldMax));
      bit  data = tb_rand::chance(40);
      env.wait_cycles(gap);
      if (!pset_on) break;
      env.host.hold_credit[0] = 1;
      env.host.hold_credit[2] = data;
      for (int k = 0; k < span && pset_on; k++) env.wait_cycles(1);
      env.host.hold_credit[0] = 0;
      env.host.hold_credit[2] = 0;
      pset_holds++;
    end
    env.host.hold_credit[0] = 0;
    env.host.hold_credit[2] = 0;
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================
  // The read requests of one access, oldest first. Each line has one access
  // at a time, so every read request of the line in the access's window is
  // its own.
  static function automatic void pset_fetches(tb_env env, eng_op op, ref pin_req fetches[$]);
    line_addr_t line = pset_line(op);
    fetches.delete();
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.req.addr != line || !pset_read_kind(r.req.opcode)) continue;
      if (r.time_sent >= op.t_addr && r.time_sent <= op.t_end) fetches.push_back(r);
    end
  endfunction

  static function automatic void pset_check_read(tb_env env, eng_op op, ref int shown);
    pin_req     fetches[$];
    line_addr_t line = pset_line(op);
    bit         alloc = op.alloc();
    axi_resp_e  expected = AxiRespOkay;
    int         unexplained = 0;
    int         causes[$];
    pset_fetches(env, op, fetches);

    // a line left uncached is requested again by its next read
    if (pset_uncached.exists(line) && fetches.size() == 0) begin
      env.model.error($sformatf(
                      "%s, AR at %0d: served without a request from a line last answered uncached",
                      op.name(),
                      op.t_addr
                      ));
    end
    if (fetches.size() > 0) begin
      pin_req last = fetches[fetches.size()-1];
      if (!alloc || pset_noncacheable(last)) pset_uncached[line] = 1;
      else pset_uncached.delete(line);
      if (alloc && last.go_seen && last.go_state == GoErr) expected = AxiRespSlvErr;
    end
    foreach (op.rresp[n])
    if (op.rresp[n] != expected)
      env.model.error($sformatf(
                      "%s, AR at %0d: beat %0d answered %s, expected %s after %0d requests",
                      op.name(),
                      op.t_addr,
                      n,
                      op.rresp[n].name(),
                      expected.name(),
                      fetches.size()
                      ));

    // an allocating read leaves as RdCurr only as its port's oldest line owed on R
    foreach (fetches[k]) begin
      bit curr = fetches[k].req.opcode == D2hRdCurr;
      if (alloc && curr) pset_curr++;
      if (alloc ? curr && !fetches[k].owed_first : !curr)
        env.model.error($sformatf(
                        "%s, AR at %0d: sent %s at %0d",
                        op.name(),
                        op.t_addr,
                        fetches[k].req.opcode.name(),
                        fetches[k].time_sent
                        ));
    end
    if (!alloc || fetches.size() == 0) return;

    pset_first++;
    for (int k = 1; k < fetches.size(); k++) begin
      causes.push_back(env.model.refetch_cause(fetches[k-1], fetches[k], op.port, pset_part[op.port]
                       ));
      pset_cause[causes[k-1]]++;
      if (causes[k-1] == RefetchNone) unexplained++;
    end
    for (int k = 1; k < fetches.size(); k++) begin
      if (causes[k-1] != RefetchNone) continue;
      if (shown < PsetShown)
        env.model.error($sformatf(
                        "%s, AR at %0d: %s %0d of %0d at %0d follows %s at %0d with no cause between (%s), expected %0d requests, seen %0d",
                        op.name(),
                        op.t_addr,
                        fetches[k].req.opcode.name(),
                        k + 1,
                        fetches.size(),
                        fetches[k].time_sent,
                        fetches[k-1].go_state.name(),
                        fetches[k-1].time_go,
                        pset_evictions(
                            env, line, fetches[k-1].time_go, fetches[k].time_sent
                        ),
                        fetches.size() - unexplained,
                        fetches.size()
                        ));
      shown++;
    end
  endfunction

  // Evictions of the line at the pins between two requests. A line held S
  // leaves silently, so none is seen for it.
  static function automatic string pset_evictions(tb_env env, line_addr_t line, longint from,
                                                  longint to);
    string text = "";
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.req.addr != line || !(r.req.opcode inside {D2hCleanEvict, D2hDirtyEvict})) continue;
      if (r.time_sent >= from && r.time_sent <= to)
        text = {text, $sformatf(" %s at %0d", r.req.opcode.name(), r.time_sent)};
    end
    return text == "" ? "no eviction at the pins" : {"evicted:", text};
  endfunction

  // Every read request of the set belongs to an access that was open when it
  // was sent
  static function automatic int pset_unowned(tb_env env, longint from);
    int count = 0;
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      bit     owned = 0;
      if (r.time_sent < from || !pset_read_kind(r.req.opcode)) continue;
      foreach (pset_done[k])
      if (!pset_done[k].is_write && pset_line(
              pset_done[k]
          ) == r.req.addr && r.time_sent >= pset_done[k].t_addr &&
              r.time_sent <= pset_done[k].t_end) begin
        owned = 1;
        break;
      end
      if (!owned) begin
        count++;
        if (count <= PsetShown)
          env.model.error($sformatf(
                          "%s line 0x%0h at %0d: no read of the line open",
                          r.req.opcode.name(),
                          r.req.addr,
                          r.time_sent
                          ));
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================
  // Two partitions share one set of a bank, the seed choosing their allowed
  // ways (1 and 2, 2 and 1, 1 and 1, 2 and 2 for seeds 1 to 4 modulo 4) and
  // whether the masks lie in one way group. A build with one partition uses
  // the first mask alone. Each partition's ports use their own lines of the
  // set, two more than twice its ways, each line by one access at a time.
  // The host answers at 5 to 200 cycles and R is held at random.
  //
  // fill_part_reads reads only. fill_part_mixed adds non-allocating reads
  // (RdCurr), writes of both kinds and snoops, and the second partition
  // reads with RdAny (a build with one partition does so for odd seeds). fill_part_go answers some RdShared and RdAny with GO-I and
  // GO-Err as well, and fill_part_credits withholds the D2H Req credits, at
  // times with the D2H Data credits, for stretches. +CYCLES sets the traffic
  // cycles.
  //
  // A read that is not a hit sends one request, RdCurr only as its port's
  // oldest line owed on R. Each further request needs one of the causes of
  // the reference model, of which these runs give a non-cacheable answer and
  // a snoop that took the line, since R is never held for 1,024 cycles here.
  static task automatic pset_run(tb_env env, int kind);
    int         seed = test_seed();
    int         variant = (seed - 1) % 4;
    int         ways[2];
    bit         group_b = (seed % 2 == 0);
    int         bank = (seed + 1) % int'(NumBanks);
    int         set = (11 + 5 * seed) % int'(env.cfg.bank_sets);
    int         cycles = PsetCycles;
    int         members[2] = '{0, 0};
    int         shown = 0;
    int         unowned;
    int         counted;
    int         reads = 0;
    int         current_reads = 0;
    int         writes = 0;
    int         answered_i = 0;
    int         answered_err = 0;
    int         rdshared;
    int         rdany;
    longint     start;
    logic [7:0] masks[2];
    string      what;
    string      read_opcode = "RdShared";

    void'($value$plusargs("CYCLES=%d", cycles));
    pset_kind  = kind;
    pset_parts = (env.cfg.num_partitions >= 2) ? 2 : 1;
    ways[0]    = (variant == 0 || variant == 2) ? 1 : 2;
    ways[1]    = (variant == 1 || variant == 2) ? 1 : 2;
    masks[0]   = pset_mask(ways[0], 0);
    masks[1]   = pset_mask(ways[1], group_b ? 4 : 2);

    env.cfg.valid_gap_max    = 2;
    env.cfg.ready_pct        = 100;
    env.cfg.d2h_init_credits = 64;
    env.cfg.fixed_latency    = 0;
    env.cfg.lat_min          = PsetLatMin;
    env.cfg.lat_max          = PsetLatMax;
    env.cfg.rdany_s_pct      = 30;
    if (kind >= PsetGo) begin
      env.cfg.go_i_pct   = 10;
      env.cfg.go_err_pct = 6;
    end
    env.watchdog_limit = longint'(cycles) * 4 + 100000;
    start_up(env);

    // Partitions, masks and lines
    for (int part = 0; part < pset_parts; part++) begin
      env.set_way_mask(part, masks[part]);
      pset_pool[part].delete();
      for (int k = 0; k < 2 * ways[part] + 2; k++)
      pset_pool[part].push_back(line_at(env, bank, set, (part == 0 ? PsetTagA : PsetTagB) + k));
    end
    if (kind != PsetReads && (pset_parts > 1 || seed % 2 == 1)) begin
      env.set_policy(pset_parts - 1, 1, 0);
      env.cfg.allow_rdany = 1;
      read_opcode = "RdAny";
    end
    foreach (env.ports[p]) begin
      pset_part[p] = p % pset_parts;
      if (pset_parts > 1) env.set_port_part(p, pset_part[p]);
      members[pset_part[p]]++;
      pset_open[p]    = 0;
      pset_next_id[p] = p;
    end
    foreach (env.ports[p]) begin
      int lines = pset_pool[pset_part[p]].size();
      pset_limit[p] = fill_ceil(lines, members[pset_part[p]]) + 1;
      if (pset_limit[p] > PsetLimitMax) pset_limit[p] = PsetLimitMax;
    end
    env.wait_cycles(4);
    what = $sformatf(
        "bank %0d set %0d, partition 0 ways 0x%02h with %0d lines%s",
        bank,
        set,
        masks[0],
        pset_pool[0].size(),
        pset_parts > 1 ? $sformatf(
            ", partition 1 ways 0x%02h with %0d lines, %s",
            masks[1],
            pset_pool[1].size(),
            read_opcode
        ) : ""
    );
    $display("%s: %s, host at %0d to %0d cycles", env.test_name, what, PsetLatMin, PsetLatMax);

    pset_busy.delete();
    pset_uncached.delete();
    pset_live.delete();
    pset_done.delete();
    pset_snoops.delete();
    pset_holds = 0;
    pset_first = 0;
    foreach (pset_cause[c]) pset_cause[c] = 0;
    pset_curr = 0;
    start   = env.cycle;
    pset_on = 1;
    fork
      pset_traffic(env);
      pset_stalls(env);
    join_none
    if (kind != PsetReads)
      fork
        pset_snoop_loop(env);
      join_none
    if (kind == PsetCredits)
      fork
        pset_credit_loop(env);
      join_none
    env.wait_cycles(cycles);

    // Everything answered once the generators stop
    pset_on = 0;
    env.wait_cycles(2);
    foreach (env.ports[p]) env.ports[p].hold_r = 0;
    env.host.hold_credit[0] = 0;
    env.host.hold_credit[2] = 0;
    env.wait_quiet();
    env.wait_cycles(2);
    pset_retire();
    if (pset_live.size() > 0)
      env.model.error($sformatf("%0d accesses open after the traffic drained", pset_live.size()));

    // Each access in its order of completion. The rule's findings are all
    // reported before the run stops.
    env.cfg.max_errors = env.model.errors + 100;
    pset_done.sort() with (item.t_end);
    foreach (pset_done[i]) begin
      eng_op op = pset_done[i];
      if (op.is_write) begin
        writes++;
        pset_uncached.delete(pset_line(op));
        if (op.bresp != AxiRespOkay)
          env.model.error($sformatf("%s: B %s, expected OKAY", op.name(), op.bresp.name()));
        continue;
      end
      if (op.alloc()) reads++;
      else current_reads++;
      pset_check_read(env, op, shown);
    end
    unowned = pset_unowned(env, start);
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.time_sent < start || !(r.req.opcode inside {D2hRdShared, D2hRdAny})) continue;
      if (r.go_state == GoI) answered_i++;
      if (r.go_state == GoErr) answered_err++;
    end
    rdshared = count_of(env, D2hRdShared);
    rdany    = count_of(env, D2hRdAny);

    $display(
        "%s: %s; %0d reads, %0d non-allocating reads, %0d writes, %0d snoops, %0d credit holds, %0d requests answered GO-I and %0d GO-Err",
        env.test_name, what, reads, current_reads, writes, pset_snoops.size(), pset_holds,
        answered_i, answered_err);
    $display(
        "%s: RdShared %0d RdAny %0d RdCurr %0d (%0d of allocating reads); first requests %0d, after a non-cacheable answer %0d, after a snoop %0d, after a held R %0d, without a cause %0d; expected at most %0d",
        env.test_name, rdshared, rdany, count_of(env, D2hRdCurr), pset_curr, pset_first,
        pset_cause[RefetchUncached], pset_cause[RefetchSnoop], pset_cause[RefetchHeld],
        pset_cause[RefetchNone], rdshared + rdany - pset_cause[RefetchNone]);
    if (pset_cause[RefetchNone] > 0)
      env.model.error(
          $sformatf("%0d read requests of the set without a cause between", pset_cause[RefetchNone]
          ));
    counted = pset_first - pset_curr;
    foreach (pset_cause[c]) counted += pset_cause[c];
    if (unowned == 0 && rdshared + rdany != counted)
      env.model.error($sformatf(
                      "%0d RdShared and RdAny at the pins, %0d counted against the reads",
                      rdshared + rdany,
                      counted
                      ));

    // Nothing of the setting left out
    if (reads < PsetReadsMin)
      env.model.error(
          $sformatf(
          "only %0d allocating reads of the set done, at least %0d expected", reads, PsetReadsMin));
    if (pset_first == 0) env.model.error("no read of the set missed");
    if (kind != PsetReads) begin
      if (current_reads == 0 || count_of(env, D2hRdCurr) == 0)
        env.model.error("no non-allocating read sent RdCurr");
      if (writes == 0) env.model.error("no write of the set done");
      if (rdany == 0 && env.cfg.allow_rdany) env.model.error("no RdAny sent");
      if (pset_snoops.size() == 0) env.model.error("no snoop sent");
    end
    if (kind >= PsetGo && (answered_i == 0 || answered_err == 0))
      env.model.error($sformatf(
                      "%0d reads answered GO-I and %0d GO-Err, at least one of each expected",
                      answered_i,
                      answered_err
                      ));
    if (kind == PsetCredits && pset_holds == 0) env.model.error("no credit hold ended");

    env.measure({env.test_name, "_rdshared"}, real'(rdshared + rdany));
    env.measure({env.test_name, "_unexplained"}, real'(pset_cause[RefetchNone]));
    for (int part = 0; part < pset_parts; part++) env.set_way_mask(part, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_vfill2_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "fill_part_reads":   pset_run(env, PsetReads);
      "fill_part_mixed":   pset_run(env, PsetMixed);
      "fill_part_go":      pset_run(env, PsetGo);
      "fill_part_credits": pset_run(env, PsetCredits);
      default:             found = 0;
    endcase
  endtask
