// -----------------------------------------------------------------------------
// tests_vkeep3.svh : kept lines beside upgrades, writes and held R
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int Vkeep3Latency = 30;
  localparam int Vkeep3TagBase = 9100;
  localparam int Vkeep3OwnHold = 200;
  localparam int Vkeep3RaiseAfter = 60;
  localparam int Vkeep3BlockCycles = 300;
  localparam int Vkeep3OpLimit = 6000;
  localparam int Vkeep3Hits = 4;
  localparam axi_id_t Vkeep3OldestId = 8'h38;

  // Cycles of an idle read miss: AR to pick, as the 10-cycle idle read hit
  // of the Interface Specification (section Limits) leaves after the 7 from
  // pick to the first beat, then pick to the request at T3 (Architecture,
  // section Budget), GO and data to F2, and the two beats of the line. A
  // dirty victim's eviction request may take the D2H Req channel first.
  localparam longint Vkeep3PickCycles = 3;
  localparam longint Vkeep3RequestCycles = 4;
  localparam longint Vkeep3EvictCycles = 1;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  static task automatic vkeep3_begin(tb_env env, int tag, logic [7:0] mask);
    vkeep2_tag = tag;
    vkeep2_held_ops.delete();
    vkeep2_kept.delete();
    vkeep2_other_ops.delete();
    vkeep2_kept_hold.delete();
    vkeep2_hold_from.delete();
    vkeep2_hold_to.delete();
    vkeep2_ways = $countones(mask);
    start_up(env);
    vkeep2_watch_start(env);
    vkeep2_host(env, Vkeep3Latency);
    env.set_way_mask(0, mask);
  endtask

  static task automatic vkeep3_end(tb_env env);
    vkeep2_watching = 0;
    env.set_way_mask(0, 8'hff);
    env.finish();
  endtask

  // Read requests of the kept lines of the holds so far, one each
  static function automatic void vkeep3_kept_once(tb_env env, longint from, string why);
    foreach (vkeep2_kept[k])
    vkeep2_expect(env, vkeep2_kept[k], from, 1, 0, $sformatf("%s, kept line %0d", why, k));
  endfunction

  // A read of a new line of the set from port 1, alone on its port, checked
  // against the idle miss with a dirty victim
  static task automatic vkeep3_read_after(tb_env env, string why);
    line_addr_t line = vkeep2_fresh(env, vkeep2_bank, vkeep2_set);
    longint     from = env.cycle;
    longint     bound = Vkeep3PickCycles + Vkeep3RequestCycles + longint'(Vkeep3Latency) +
        Vkeep2FillCycles + Vkeep2BeatCycles + Vkeep3EvictCycles;
    eng_op      op = env.ports[1].read_line(line, 1, 8'h22);
    env.ports[1].push(op);
    env.wait_op(op, Vkeep3OpLimit);
    expect_resp(env, op, AxiRespOkay, why);
    vkeep2_expect(env, line, from, 1, 0, why);
    $display("[%0d] %s: %s, line 0x%0h:%s, AR at %0d, done at %0d, %0d cycles (bound %0d)",
             env.cycle, env.test_name, why, line, vkeep2_list(env, line, from), op.t_addr,
             op.t_end, op.t_end - op.t_addr, bound);
    if (op.t_end - op.t_addr > bound)
      env.model.error($sformatf(
                      "%s: %s AR at %0d done at %0d, %0d cycles, bound %0d",
                      why,
                      op.name(),
                      op.t_addr,
                      op.t_end,
                      op.t_end - op.t_addr,
                      bound
                      ));
  endtask

  // ===========================================================================
  // A kept line upgraded by another port
  // ===========================================================================
  // The partition of every port may allocate way 0 only. Port 0 holds R and
  // reads H1, X and H2 to H4 with one ID, so X is filled S without a return
  // slot and kept. Port 1 then writes part of X, an upgrade by RdOwn. In the
  // first round port 0 raises R after port 1's B, in the second while the
  // host holds the RdOwn for 200 cycles, so that the re-presented read finds
  // X pending for port 1's tracker. Before R is raised port 1 also reads a
  // new line Z of the set, which must wait for X's read and then take the
  // way within a set park of it (RdCurr is allowed once X heads port 0's R
  // order without its data). Port 0's read is checked by the model and X is
  // requested once for it. After it has been served the kept bit is gone,
  // so a read of a new line Y of the set from port 1 is an idle miss by
  // RdShared, not RdCurr, within the bound of vkeep3_read_after.
  static task automatic t_keep_upgrade_read(tb_env env);
    int seed = test_seed();
    vkeep3_begin(env, Vkeep3TagBase + 100 * seed, 8'h01);
    vkeep2_bank = seed % int'(NumBanks);
    for (int round = 0; round < 2; round++) begin
      string      why = $sformatf("round %0d", round);
      longint     from = env.cycle;
      line_addr_t x;
      line_addr_t z_line;
      eng_op      write;
      eng_op      z;
      eng_op      x_op;
      pin_req     own;
      pin_req     z_req;
      vkeep2_set = (3 + 5 * round + 2 * seed) % int'(env.cfg.bank_sets);
      vkeep2_kept.delete();
      vkeep2_kept_hold.delete();
      vkeep2_held_ops.delete();
      vkeep2_keep(env, 1);
      x    = vkeep2_kept[0];
      x_op = vkeep2_held_ops[1];

      // Upgrade of the kept line
      env.host.hold_own_cycles = round == 1 ? Vkeep3OwnHold : 0;
      write = env.ports[1].write_bytes(x, tb_rand::line(), vfill_partial_mask(), 1, 8'h23);
      env.ports[1].push(write);
      if (round == 0) begin
        env.wait_op(write, Vkeep3OpLimit);
      end else begin
        while (last_req(
            env, x, D2hRdOwn
        ) == null || last_req(
            env, x, D2hRdOwn
        ).time_sent < from) begin
          if (env.cycle - from > longint'(Vkeep3OpLimit))
            $fatal(1, "[%0d] %s: %s: no RdOwn for X", env.cycle, env.test_name, why);
          env.wait_cycles(1);
        end
      end

      // A miss of the set while X holds the only way
      z_line = vkeep2_fresh(env, vkeep2_bank, vkeep2_set);
      z = env.ports[1].read_line(z_line, 1, 8'h26);
      env.ports[1].push(z);
      env.wait_cycles(Vkeep3RaiseAfter);
      if (round == 1 && write.done) env.model.error({why, ": upgrade done before R was raised"});
      vkeep2_release(env);
      env.wait_op(write, Vkeep3OpLimit);
      env.wait_op(z, Vkeep3OpLimit);
      expect_resp(env, z, AxiRespOkay, {why, ", Z"});
      vkeep2_expect(env, z_line, z.t_addr, 1, 1, {why, ", Z"});
      z_req = vkeep2_first_req(env, z_line, z.t_addr);
      if (z_req != null && z_req.time_sent < vkeep2_hold_to[$])
        env.model.error($sformatf(
                        "%s: Z's %s at %0d, before port 0 raised R at %0d while X holds the only way",
                        why,
                        z_req.req.opcode.name(),
                        z_req.time_sent,
                        vkeep2_hold_to[$]
                        ));
      if (z_req != null && z_req.req.opcode == D2hRdShared &&
          z_req.time_sent > x_op.t_end + Vkeep2ParkCycles + 1)
        env.model.error($sformatf(
                        "%s: Z's RdShared at %0d, more than %0d cycles after X's read was served at %0d",
                        why,
                        z_req.time_sent,
                        Vkeep2ParkCycles + 1,
                        x_op.t_end
                        ));
      env.host.hold_own_cycles = 0;
      expect_resp(env, write, AxiRespOkay, {why, ", upgrade"});
      own = last_req(env, x, D2hRdOwn);
      if (own == null || own.time_sent < from)
        env.model.error($sformatf("%s: X 0x%0h written without an RdOwn", why, x));
      $display(
          "[%0d] %s: %s, X 0x%0h:%s, RdOwn at %0d, B at %0d, R raised at %0d, X read done at %0d, Z 0x%0h:%s",
          env.cycle, env.test_name, why, x, vkeep2_list(env, x, from),
          own == null ? -1 : own.time_sent, write.t_end, vkeep2_hold_to[$], x_op.t_end, z_line,
          vkeep2_list(env, z_line, from));
      vkeep2_expect(env, x, from, 1, 0, {why, ", X kept through its upgrade"});
      vkeep3_read_after(env, {why, ", read of the set after X was served"});
    end
    env.host.hold_own_cycles = 0;
    vkeep3_end(env);
  endtask

  // ===========================================================================
  // Writes beside a set of kept ways
  // ===========================================================================
  // The seed gives the partition one way (odd) or two, and every allowed way
  // is kept for port 0, whose R stays low. Port 1 writes new lines of the
  // set, in part and in full, one at a time, then every other port writes
  // one line together, and then port 1 once more with the partition's
  // write_cur set. Each write is sent at once without allocation, WrInv
  // with its byte mask or ItoMWr (WrCur) for a full line (Interface
  // Specification, section GO outcomes), and its B follows within the bound
  // of vkeep2_check_set, long before the R hold could free a way. After R is
  // raised each written line is read back by port 1 and misses. The kept
  // lines are requested once.
  static task automatic t_keep_write_bypass(tb_env env);
    int         seed = test_seed();
    logic [7:0] mask = seed % 2 == 1 ? 8'h01 : 8'h03;
    longint     from;
    eng_op      reads[$];
    line_addr_t written[$];
    vkeep3_begin(env, Vkeep3TagBase + 1000 + 100 * seed, mask);
    vkeep2_bank = (seed + 1) % int'(NumBanks);
    vkeep2_set  = (11 + 3 * seed) % int'(env.cfg.bank_sets);
    env.cfg.allow_wrcur = 1;
    from = env.cycle;
    vkeep2_keep(env, vkeep2_ways);

    for (int round = 0; round < 4; round++) begin
      eng_op group[$];
      if (round == 3) env.set_policy(0, 0, 1);
      for (int p = 1; p < env.ports.size(); p++) begin
        line_addr_t line = vkeep2_fresh(env, vkeep2_bank, vkeep2_set);
        mask_t      bytes = (round == 1 || round == 3 || p % 2 == 0) ? '1 : vfill_partial_mask();
        eng_op      op;
        if (round != 2 && p != 1) continue;
        op = env.ports[p].write_bytes(line, tb_rand::line(), bytes, 1, vkeep2_id(env, p));
        env.ports[p].push(op);
        group.push_back(op);
        written.push_back(line);
      end
      vkeep2_wait_all(env, group, Vkeep3OpLimit, $sformatf("writes, round %0d", round));
      vkeep2_okay(env, group, $sformatf("writes, round %0d", round));
      foreach (group[i]) begin
        pin_req r = vkeep2_first_req(env, line_of(group[i].aw.addr), group[i].t_addr);
        bit     full = group[i].wstrb[0] == '1 && group[i].wstrb[1] == '1;
        d2h_req_opcode_e want = !full ? D2hWrInv : (round == 3 ? D2hWrCur : D2hItoMWr);
        if (r != null && r.req.opcode != want)
          env.model.error($sformatf(
                          "%s: sent %s, expected %s while every way is kept",
                          group[i].name(),
                          r.req.opcode.name(),
                          want.name()
                          ));
        if (group[i].t_end >= vkeep2_free_at(vkeep2_hold_from[0]))
          env.model.error($sformatf(
                          "%s: B at %0d, after the R hold from %0d could free a way",
                          group[i].name(),
                          group[i].t_end,
                          vkeep2_hold_from[0]
                          ));
        $display("[%0d] %s: round %0d, %s:%s, AW at %0d, B at %0d", env.cycle, env.test_name,
                 round, group[i].name(), r == null ? " no request" : $sformatf
                 (" %s at %0d", r.req.opcode.name(), r.time_sent), group[i].t_addr, group[i].t_end);
      end
      vkeep2_check_set(env, group, vkeep2_hold_from[0], 0, $sformatf("writes, round %0d", round));
    end
    env.set_policy(0, 0, 0);
    vkeep2_release(env);
    vkeep3_kept_once(env, from, "after the writes");

    // Written lines read back
    foreach (written[i]) begin
      eng_op op = env.ports[1].read_line(written[i], 1, vkeep2_id(env, 1));
      env.ports[1].push(op);
      reads.push_back(op);
      env.wait_op(op, Vkeep3OpLimit);
    end
    vkeep2_okay(env, reads, "reads of the written lines");
    foreach (reads[i])
      if (vkeep2_count(env, written[i], reads[i].t_addr, D2hRdShared) != 1)
        env.model.error($sformatf(
                        "%s: line written without allocation, read with%s",
                        reads[i].name(),
                        vkeep2_list(
                            env, written[i], reads[i].t_addr
                        )
                        ));
    env.cfg.allow_wrcur = 0;
    vkeep3_end(env);
  endtask

  // ===========================================================================
  // Oldest reads waiting on each other's kept lines
  // ===========================================================================
  // Two ways of one set. Ports 0 and 1 each write part of a line A of the
  // set without allocation, and the host holds both writes behind 300-cycle
  // snoops of their lines. Each port then reads, with one ID, its line A,
  // which waits in the port behind the write and is its oldest read, a new
  // line Y of the set and four resident lines of other sets. The hits fill
  // the return slots behind the oldest read, so each Y is filled without a
  // slot and kept, one way for each port. When the writes end, each oldest
  // read finds both ways kept for ports whose oldest lines wait for their
  // data, and is sent as RdCurr (Architecture, section "Kept lines"). The
  // second of the two may send RdShared only once the first one's data is
  // in. Every read completes, and each Y is requested once.
  static task automatic t_keep_oldest_curr(tb_env env);
    int         seed = test_seed();
    longint     from;
    line_addr_t oldest[2];
    line_addr_t kept[2];
    line_addr_t hits[2][$];
    eng_op      writes[2];
    eng_op      firsts[2];
    eng_op      reads[$];
    pin_req     sent[2];
    host_txn    blockers[2];
    vkeep3_begin(env, Vkeep3TagBase + 2000 + 100 * seed, 8'h03);
    vkeep2_bank = (seed + 2) % int'(NumBanks);
    vkeep2_set  = (6 + 5 * seed) % int'(env.cfg.bank_sets);
    from = env.cycle;

    // Resident lines of other sets
    for (int p = 0; p < 2; p++)
      for (int k = 0; k < Vkeep3Hits; k++) begin
        eng_op op;
        hits[p].push_back(vkeep2_fresh(
                          env, vkeep2_bank, (vkeep2_set + 1 + k) % int'(env.cfg.bank_sets)));
        env.read_line(p, hits[p][k], 1, op);
      end

    // Writes held at the host, both released in one cycle
    for (int p = 0; p < 2; p++) begin
      oldest[p]   = vkeep2_fresh(env, vkeep2_bank, vkeep2_set);
      kept[p]     = vkeep2_fresh(env, vkeep2_bank, vkeep2_set);
      blockers[p] = env.host.snoop(oldest[p], SnpInv);
      blockers[p].snoop_delay = Vkeep3BlockCycles;
      writes[p] = env.ports[p].write_bytes(oldest[p], tb_rand::line(), vfill_partial_mask(), 0,
                                           8'h24);
      env.ports[p].push(writes[p]);
    end
    while (writes[0].t_start == 0 || writes[1].t_start == 0) env.wait_cycles(1);
    env.wait_cycles(2);

    // Oldest reads, the reads kept and the hits behind them
    for (int p = 0; p < 2; p++) begin
      firsts[p] = env.ports[p].read_line(oldest[p], 1, Vkeep3OldestId);
      env.ports[p].push(firsts[p]);
      reads.push_back(firsts[p]);
    end
    env.wait_cycles(2);
    for (int p = 0; p < 2; p++) begin
      eng_op op = env.ports[p].read_line(kept[p], 1, Vkeep3OldestId);
      env.ports[p].push(op);
      reads.push_back(op);
    end
    env.wait_cycles(2);
    for (int p = 0; p < 2; p++)
      foreach (hits[p][k]) begin
        eng_op op = env.ports[p].read_line(hits[p][k], 1, Vkeep3OldestId);
        env.ports[p].push(op);
        reads.push_back(op);
      end
    for (int p = 0; p < 2; p++) vkeep2_wait_fill(env, kept[p], from);
    env.wait_cycles(10);
    for (int p = 0; p < 2; p++)
      if (writes[p].done || firsts[p].done)
        env.model.error($sformatf("port %0d: oldest write or read done before its snoop", p));

    vkeep2_wait_all(env, reads, Vkeep3OpLimit + Vkeep3BlockCycles, "reads after the writes");
    foreach (writes[p]) begin
      env.wait_op(writes[p], Vkeep3OpLimit);
      expect_resp(env, writes[p], AxiRespOkay, "blocking writes");
    end
    vkeep2_okay(env, reads, "reads after the writes");
    env.wait_cycles(10);

    // Requests of the oldest reads and the kept lines
    for (int p = 0; p < 2; p++) begin
      pin_req fetches[$];
      vkeep2_fetches(env, oldest[p], from, fetches);
      sent[p] = fetches.size() > 0 ? fetches[0] : null;
      $display(
          "%s: port %0d, oldest read line 0x%0h:%s, Y 0x%0h:%s, write B at %0d, read done at %0d",
          env.test_name, p, oldest[p], vkeep2_list(env, oldest[p], from), kept[p], vkeep2_list(
          env, kept[p], from), writes[p].t_end, firsts[p].t_end);
      if (fetches.size() != 1)
        env.model.error($sformatf(
                        "port %0d: oldest read line 0x%0h requests%s, expected one",
                        p,
                        oldest[p],
                        vkeep2_list(
                            env, oldest[p], from
                        )
                        ));
      vkeep2_expect(env, kept[p], from, 1, 0, $sformatf("port %0d, Y", p));
    end
    if (sent[0] != null && sent[1] != null) begin
      int first = sent[0].time_sent <= sent[1].time_sent ? 0 : 1;
      int second = 1 - first;
      longint first_data = sent[first].time_sent + longint'(Vkeep3Latency);
      if (sent[first].req.opcode != D2hRdCurr)
        env.model.error($sformatf(
                        "port %0d: oldest read sent %s at %0d with both ways kept, expected RdCurr",
                        first,
                        sent[first].req.opcode.name(),
                        sent[first].time_sent
                        ));
      if (sent[second].req.opcode != D2hRdCurr && sent[second].time_sent < first_data)
        env.model.error($sformatf(
                        "port %0d: oldest read sent %s at %0d while port %0d's RdCurr at %0d waits for its data, expected RdCurr",
                        second,
                        sent[second].req.opcode.name(),
                        sent[second].time_sent,
                        first,
                        sent[first].time_sent
                        ));
    end
    vkeep3_end(env);
  endtask

  // ===========================================================================
  // A miss beside ways kept for a port that holds R for good
  // ===========================================================================
  // The seed gives the partition one way (odd) or two, and every allowed way
  // is kept for port 0, whose R stays low. Port 1 reads a new line Y of the
  // set. Port 0's oldest line has its data, so Y may not leave as RdCurr.
  // Y's RdShared is sent no earlier than the hold's RHeldCycles-th cycle,
  // and Y completes within the bound of vkeep2_free_at: the release, the set
  // park and its own round trip. After R is raised, exactly one kept line
  // has lost its way to Y and is requested again.
  static task automatic t_keep_held_release(tb_env env);
    int         seed = test_seed();
    logic [7:0] mask = seed % 2 == 1 ? 8'h01 : 8'h03;
    longint     from;
    longint     held_from;
    longint     bound;
    line_addr_t y;
    eng_op      op;
    pin_req     r;
    int         total = 0;
    vkeep3_begin(env, Vkeep3TagBase + 3000 + 100 * seed, mask);
    vkeep2_bank = (seed + 3) % int'(NumBanks);
    vkeep2_set  = (8 + 3 * seed) % int'(env.cfg.bank_sets);
    from = env.cycle;
    vkeep2_keep(env, vkeep2_ways);
    held_from = vkeep2_hold_from[0];
    bound = vkeep2_free_at(held_from) + Vkeep2ParkCycles + 1 + longint'(Vkeep3Latency) +
        Vkeep2FillCycles + Vkeep2BeatCycles;

    y  = vkeep2_fresh(env, vkeep2_bank, vkeep2_set);
    op = env.ports[1].read_line(y, 1, 8'h25);
    env.ports[1].push(op);
    env.wait_op(op, Vkeep3OpLimit);
    expect_resp(env, op, AxiRespOkay, "read of the set");
    r = vkeep2_first_req(env, y, op.t_addr);
    $display("[%0d] %s: R held from %0d, Y 0x%0h AR at %0d:%s, done at %0d (from %0d, bound %0d)",
             env.cycle, env.test_name, held_from, y, op.t_addr, vkeep2_list(env, y, op.t_addr),
             op.t_end, held_from + longint'(RHeldCycles) - 1, bound);
    vkeep2_expect(env, y, op.t_addr, 1, 0, "Y");
    if (r != null && r.time_sent < held_from + longint'(RHeldCycles) - 1)
      env.model.error($sformatf(
                      "Y's %s at %0d, before cycle %0d of the R hold from %0d",
                      r.req.opcode.name(),
                      r.time_sent,
                      RHeldCycles,
                      held_from
                      ));
    if (op.t_end > bound)
      env.model.error($sformatf(
                      "Y done at %0d, bound %0d (R held from %0d)", op.t_end, bound, held_from));
    vkeep2_release(env);

    // One kept line lost its way
    foreach (vkeep2_kept[k]) begin
      int count = vkeep2_count(
          env, vkeep2_kept[k], from, D2hRdShared
      ) + vkeep2_count(
          env, vkeep2_kept[k], from, D2hRdCurr
      );
      $display("%s: kept line 0x%0h:%s", env.test_name, vkeep2_kept[k], vkeep2_list(
               env, vkeep2_kept[k], from));
      total += count;
      vkeep2_refetch_after(env, k, from, "kept line");
    end
    if (total != vkeep2_ways + 1)
      env.model.error($sformatf(
                      "%0d read requests of %0d kept lines, expected %0d (one way taken by Y)",
                      total,
                      vkeep2_ways,
                      vkeep2_ways + 1
                      ));
    env.measure({env.test_name, "_done"}, real'(op.t_end - held_from));
    vkeep3_end(env);
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_vkeep3_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "keep_upgrade_read": t_keep_upgrade_read(env);
      "keep_write_bypass": t_keep_write_bypass(env);
      "keep_oldest_curr":  t_keep_oldest_curr(env);
      "keep_held_release": t_keep_held_release(env);
      default:             found = 0;
    endcase
  endtask
