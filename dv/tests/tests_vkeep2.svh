// -----------------------------------------------------------------------------
// tests_vkeep2.svh : lines kept for reads filled without a return slot
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int Vkeep2Latency = 20;
  localparam int Vkeep2HoldCycles = 300;
  localparam int Vkeep2BlockCycles = 700;
  localparam int Vkeep2OpLimit = 6000;
  localparam int Vkeep2FlushLimit = 20000;
  localparam int Vkeep2SnoopBound = 40;
  localparam int Vkeep2SetRounds = 4;
  localparam int Vkeep2SetReads = 8;
  localparam int Vkeep2SmallReads = 11;
  localparam int Vkeep2WriteRounds = 6;
  localparam int Vkeep2MissOps = 6;
  localparam int Vkeep2MissOpen = 3;
  localparam int Vkeep2PressReads = 2;
  localparam int Vkeep2TagBase = 5200;
  localparam axi_id_t Vkeep2HeldId = 8'h30;

  // Cycles of the R-held release, derived in vkeep2_free_at
  localparam longint Vkeep2ReportCycles = 2;
  localparam longint Vkeep2ParkCycles = 13;
  localparam longint Vkeep2FillCycles = 6;
  localparam longint Vkeep2BeatCycles = 3;
  localparam longint Vkeep2SplitCycles = 8;
  localparam longint Vkeep2HitCycles = 12;
  localparam longint Vkeep2ReplayCycles = 16;
  localparam longint Vkeep2WriteCycles = 16;

  // Held-port test kinds
  localparam int Vkeep2Writes = 0;
  localparam int Vkeep2Flush = 1;
  localparam int Vkeep2Misses = 2;
  localparam int Vkeep2Snoop = 3;

  // ===========================================================================
  // Run state
  // ===========================================================================
  static int         vkeep2_tag;
  static int         vkeep2_bank;
  static int         vkeep2_set;
  static eng_op      vkeep2_held_ops[$];
  static line_addr_t vkeep2_kept[$];
  static eng_op      vkeep2_other_ops[$];
  static int         vkeep2_next_id[MaxPorts];
  static int         vkeep2_kind;
  static int         vkeep2_ways;
  static bit         vkeep2_watching;
  static longint     vkeep2_r_since[MaxPorts];
  static longint     vkeep2_hold_from[$];
  static longint     vkeep2_hold_to[$];
  static int         vkeep2_kept_hold[$];

  // ===========================================================================
  // Helpers
  // ===========================================================================
  static function automatic line_addr_t vkeep2_fresh(tb_env env, int bank, int set);
    vkeep2_tag++;
    return line_at(env, bank, set, vkeep2_tag);
  endfunction

  static function automatic bit vkeep2_read_op(d2h_req_opcode_e op);
    return op inside {D2hRdShared, D2hRdAny, D2hRdCurr};
  endfunction

  // Read requests of a line sent from cycle from on, oldest first
  static function automatic void vkeep2_fetches(tb_env env, line_addr_t line, longint from,
                                                ref pin_req fetches[$]);
    fetches.delete();
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.req.addr == line && vkeep2_read_op(r.req.opcode) && r.time_sent >= from)
        fetches.push_back(r);
    end
  endfunction

  static function automatic int vkeep2_count(tb_env env, line_addr_t line, longint from,
                                             d2h_req_opcode_e op);
    pin_req fetches[$];
    int     count = 0;
    vkeep2_fetches(env, line, from, fetches);
    foreach (fetches[k]) if (fetches[k].req.opcode == op) count++;
    return count;
  endfunction

  static function automatic string vkeep2_list(tb_env env, line_addr_t line, longint from);
    pin_req fetches[$];
    string  text = "";
    vkeep2_fetches(env, line, from, fetches);
    foreach (fetches[k])
    text = {text, $sformatf(" %s at %0d", fetches[k].req.opcode.name(), fetches[k].time_sent)};
    return fetches.size() == 0 ? " none" : text;
  endfunction

  // A read of the line answered with exactly the requests given, RdCurr
  // counted only where the test allows it and the reference model found the
  // read its port's oldest line owed on R
  static function automatic void vkeep2_expect(tb_env env, line_addr_t line, longint from,
                                               int shared, bit curr_ok, string why);
    pin_req fetches[$];
    bit     good;
    vkeep2_fetches(env, line, from, fetches);
    good = fetches.size() == shared;
    foreach (fetches[k])
    if (fetches[k].req.opcode == D2hRdCurr && !(curr_ok && fetches[k].owed_first)) good = 0;
    if (!good)
      env.model.error($sformatf(
                      "%s: line 0x%0h read requests%s, expected %0d RdShared%s",
                      why,
                      line,
                      vkeep2_list(
                          env, line, from
                      ),
                      shared,
                      curr_ok ? " (or RdCurr)" : ""
                      ));
  endfunction

  static function automatic axi_id_t vkeep2_id(tb_env env, int port);
    for (int k = 0; k < 32; k++) begin
      axi_id_t id = axi_id_t'('h40 + (vkeep2_next_id[port] + k) % 32);
      if (!env.ports[port].id_busy(id)) begin
        vkeep2_next_id[port] = (vkeep2_next_id[port] + k + 1) % 32;
        return id;
      end
    end
    return axi_id_t'('h40);
  endfunction

  // An atomic that returns its old value on R, so the model takes the old
  // value from R when it does not hold the line's bytes alone. No write of the
  // line may be open while it runs.
  static function automatic eng_op vkeep2_atomic(tb_env env, int port, line_addr_t line);
    int unsigned kind = tb_rand::below(3);
    int          size = int'(tb_rand::below(4));
    logic [5:0]  atop;
    int unsigned offset;
    case (kind)
      0: atop = {2'b10, 1'(tb_rand::below(2)), 3'(tb_rand::below(8))};
      1: atop = 6'b110000;
      default: begin
        atop = 6'b110001;
        size = 1 + int'(tb_rand::below(5));
      end
    endcase
    offset = tb_rand::below(64 >> size) << size;
    return env.ports[port].atomic(
        paddr_of(
            line
        ) + PaddrWidth'(offset),
        atop,
        size,
        {
          tb_rand::next(), tb_rand::next()
        },
        {
          tb_rand::next(), tb_rand::next()
        },
        vkeep2_id(
            env, port)
    );
  endfunction

  // A line read by one read of port is requested once, and again only with
  // a cause of the reference model since the request before
  static function automatic void vkeep2_check_causes(tb_env env, line_addr_t line, int port,
                                                     longint from, string why);
    pin_req fetches[$];
    vkeep2_fetches(env, line, from, fetches);
    if (fetches.size() == 0)
      env.model.error($sformatf("%s: line 0x%0h never requested", why, line));
    for (int k = 1; k < fetches.size(); k++) begin
      refetch_e cause = env.model.refetch_cause(fetches[k-1], fetches[k], port, 0);
      if (cause != RefetchNone) continue;
      env.model.error($sformatf(
                      "%s: line 0x%0h read requests%s, request %0d with no cause since the one before",
                      why,
                      line,
                      vkeep2_list(
                          env, line, from
                      ),
                      k + 1
                      ));
    end
  endfunction

  static task automatic vkeep2_host(tb_env env, int latency);
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = latency;
    env.cfg.ready_pct     = 100;
    env.cfg.valid_gap_max = 0;
  endtask

  // Wait for GO and data of the last read request of a line
  static task automatic vkeep2_wait_fill(tb_env env, line_addr_t line, longint from);
    longint start = env.cycle;
    forever begin
      pin_req fetches[$];
      vkeep2_fetches(env, line, from, fetches);
      if (fetches.size() > 0 && fetches[$].go_seen && fetches[$].data_seen) break;
      if (env.cycle - start > longint'(Vkeep2OpLimit)) begin
        env.report_outstanding();
        $fatal(1, "[%0d] %s: line 0x%0h not filled after %0d cycles", env.cycle, env.test_name,
               line, Vkeep2OpLimit);
      end
      env.wait_cycles(1);
    end
  endtask

  static task automatic vkeep2_wait_all(tb_env env, eng_op ops[$], int limit, string why);
    longint start = env.cycle;
    foreach (ops[i]) begin
      while (!ops[i].done) begin
        if (env.cycle - start > longint'(limit)) begin
          env.report_outstanding();
          $fatal(1, "[%0d] %s: %s: %s not done after %0d cycles", env.cycle, env.test_name, why,
                 ops[i].name(), limit);
        end
        env.wait_cycles(1);
      end
    end
  endtask

  static task automatic vkeep2_okay(tb_env env, eng_op ops[$], string why);
    foreach (ops[i]) begin
      if (ops[i].is_atomic) continue;
      expect_resp(env, ops[i], AxiRespOkay, why);
    end
  endtask

  // First cycle of each port's current run of R valid without a handshake,
  // -1 while there is none. Sampled after the testbench drives RREADY, as
  // the ports sample.
  static task automatic vkeep2_watch_r(tb_env env);
    foreach (vkeep2_r_since[p]) vkeep2_r_since[p] = -1;
    while (vkeep2_watching) begin
      @(negedge env.hvif.clk);
      #1;
      foreach (env.ports[p]) begin
        if (env.ports[p].vif.rvalid !== 1'b1 || env.ports[p].vif.rready === 1'b1)
          vkeep2_r_since[p] = -1;
        else if (vkeep2_r_since[p] < 0) vkeep2_r_since[p] = env.cycle;
      end
    end
  endtask

  static task automatic vkeep2_watch_start(tb_env env);
    vkeep2_watching = 1;
    fork
      vkeep2_watch_r(env);
    join_none
    env.wait_cycles(1);
  endtask

  // ===========================================================================
  // Bounds of the R-held release
  // ===========================================================================
  // From the Architecture, section "Kept lines". A way kept for a port counts
  // as not kept once the port has held a line on R without a handshake in
  // each of the last RHeldCycles cycles. The port reports that from a flop
  // and dh_tag registers the report at T1, so T2 sees it 2 cycles after the
  // last cycle of the count (Vkeep2ReportCycles). A miss parked on the set
  // is presented again 8 cycles after its outcome, one cycle after T2, is
  // picked at most 2 cycles later, as the 10-cycle idle read hit allows, and
  // reaches T2 three cycles after the pick, so 13 cycles after the first T2
  // that sees the report (Vkeep2ParkCycles), behind at most one pick of each
  // other port. Its request leaves at T3.
  //
  // The access then ends within its own round trip, counted from the cycle
  // in which its GO and data are in: 6 cycles to F2 (section Budget), one
  // more for each other fill of the bank that came in during those cycles,
  // as the fill lane takes one per cycle, and 3 cycles for the two beats of
  // the line, whose first leaves a cycle after F2 from the completion or a
  // cycle later from the return slot (section Engine ports), after the R
  // beats of other lines of its port that leave first. A cacheable read
  // whose port has no usable credit at F2 is woken instead, presented again
  // and served as a hit from its kept line, which takes the wake, the
  // 10-cycle idle hit and the second beat (Vkeep2HitCycles) behind one pick
  // of each other port. The non-cacheable line of a RdCurr is offered to the
  // port outside the budget and is given 2 cycles more.
  //
  // A write or atomic replayed after its fill ends with B within the partial
  // write hit bound of the Interface Specification (section "Bounds under
  // contention") at W = 1 and N = 0, 16 + T + 2 cycles. A write sent
  // without allocation takes 16 cycles from AW to its request and 16 from
  // the host's answer to B, which the testbench host may split into GO and
  // WritePull up to 8 cycles apart (Vkeep2SplitCycles), and 3 more for each
  // other such write beside it, as the channels carry one message per cycle
  // and each write has a D2H request, a GO and a WritePull. A miss that
  // finds the ways taken by other misses of the set waits one such round for
  // the misses already in flight and one for each way's worth of requests
  // sent ahead of it.
  static function automatic longint vkeep2_free_at(longint held_from);
    return held_from + longint'(RHeldCycles) - 1 + longint'(Vkeep2ReportCycles);
  endfunction

  static function automatic longint vkeep2_replay(tb_env env);
    return Vkeep2ReplayCycles + longint'(env.ports.size()) + 2;
  endfunction

  // R beats of other accesses in ops of the port of op that ended between
  // from and op, which op's own beats may have waited for
  static function automatic longint vkeep2_r_ahead(eng_op ops[$], eng_op op, longint from);
    longint beats = 0;
    foreach (ops[i])
    if (ops[i] != op && ops[i].port == op.port && ops[i].t_end > from && ops[i].t_end < op.t_end)
      beats += longint'(ops[i].rdata.size());
    return beats;
  endfunction

  // Other fills of the bank of r whose GO and data came in during its last
  // Vkeep2FillCycles cycles before F2
  static function automatic longint vkeep2_fills_ahead(tb_env env, pin_req r);
    longint count = 0;
    foreach (env.model.req_history[i]) begin
      pin_req other = env.model.req_history[i];
      if (other == r || other.time_done < r.time_done - Vkeep2FillCycles) continue;
      if (other.time_done > r.time_done || other.req.addr % line_addr_t'(NumBanks) != r.req.addr % line_addr_t'(NumBanks))
        continue;
      if (other.req.opcode inside {D2hRdShared, D2hRdAny, D2hRdCurr, D2hRdOwn, D2hRdOwnNoData})
        count++;
    end
    return count;
  endfunction

  // Other writes in ops sent without allocation while op was open
  static function automatic longint vkeep2_writes_beside(tb_env env, eng_op ops[$], eng_op op);
    longint count = 0;
    foreach (ops[i]) begin
      pin_req r;
      if (ops[i] == op || !ops[i].is_write || ops[i].is_atomic) continue;
      if (ops[i].t_addr > op.t_end || ops[i].t_end < op.t_addr) continue;
      r = vkeep2_first_req(env, line_of(ops[i].aw.addr), ops[i].t_addr);
      if (r != null && r.req.opcode inside {D2hWrInv, D2hItoMWr, D2hWrCur}) count++;
    end
    return count;
  endfunction

  // Latest end of op, whose first request of its line is r
  static function automatic longint vkeep2_end_bound(tb_env env, eng_op ops[$], eng_op op,
                                                     pin_req r);
    longint latency = longint'(env.cfg.fixed_lat);
    longint beside = 3 * vkeep2_writes_beside(env, ops, op);
    longint fill = r.time_done + Vkeep2FillCycles + vkeep2_fills_ahead(env, r);
    longint uncached = r.req.opcode == D2hRdCurr ? 2 : 0;
    if (r.req.opcode inside {D2hWrInv, D2hItoMWr, D2hWrCur})
      return r.time_sent + latency + Vkeep2SplitCycles + Vkeep2WriteCycles + beside;
    if (op.is_write) return fill + vkeep2_replay(env);
    if (r.req.opcode == D2hRdCurr)
      return fill + Vkeep2BeatCycles + uncached + vkeep2_r_ahead(ops, op, r.time_sent);
    return fill + Vkeep2HitCycles + longint'(env.ports.size()) + vkeep2_r_ahead(
        ops, op, r.time_sent
    );
  endfunction

  static function automatic longint vkeep2_round(tb_env env);
    return 1 + longint'(env.cfg.fixed_lat) + Vkeep2FillCycles + vkeep2_replay(env) +
        Vkeep2ParkCycles + longint'(env.ports.size());
  endfunction

  static function automatic bit vkeep2_in_set(tb_env env, line_addr_t line);
    return int'(line % line_addr_t'(NumBanks)) == vkeep2_bank &&
        int'((line / line_addr_t'(NumBanks)) % line_addr_t'(env.cfg.bank_sets)) == vkeep2_set;
  endfunction

  static function automatic bit vkeep2_allocating(d2h_req_opcode_e op);
    return op inside {D2hRdShared, D2hRdAny, D2hRdOwn, D2hRdOwnNoData};
  endfunction

  // First request of a line from cycle from on that an engine access sends
  static function automatic pin_req vkeep2_first_req(tb_env env, line_addr_t line, longint from);
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.req.addr != line || r.time_sent < from) continue;
      if (r.req.opcode inside {D2hRdShared, D2hRdAny, D2hRdCurr, D2hRdOwn, D2hRdOwnNoData, D2hWrInv,
                               D2hItoMWr, D2hWrCur})
        return r;
    end
    return null;
  endfunction

  // Last request of a line sent from from to to that an engine access sends
  static function automatic pin_req vkeep2_last_req(tb_env env, line_addr_t line, longint from,
                                                    longint to);
    pin_req last = null;
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.req.addr != line || r.time_sent < from || r.time_sent > to) continue;
      if (r.req.opcode inside {D2hRdShared, D2hRdAny, D2hRdCurr, D2hRdOwn, D2hRdOwnNoData, D2hWrInv,
                               D2hItoMWr, D2hWrCur})
        last = r;
    end
    return last;
  endfunction

  // Allocating requests of other lines of the set sent from from to before to
  static function automatic int vkeep2_ahead(tb_env env, line_addr_t line, longint from,
                                             longint to);
    int count = 0;
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.time_sent < from || r.time_sent >= to || r.req.addr == line) continue;
      if (vkeep2_allocating(r.req.opcode) && vkeep2_in_set(env, r.req.addr)) count++;
    end
    return count;
  endfunction

  // Accesses of new lines of the set by the other ports while port 0 holds
  // R from held_from, against the bounds above. A write decided while every
  // way is kept goes out at once without allocation. No other access
  // allocates before the hold's RHeldCycles-th cycle, unless early is set
  // because a way of the set was freed by other means.
  static function automatic void vkeep2_check_set(tb_env env, eng_op ops[$], longint held_from,
                                                  bit early, string why);
    longint free_at = vkeep2_free_at(held_from);
    longint round = vkeep2_round(env);
    longint park = Vkeep2ParkCycles + longint'(env.ports.size()) + 1;
    foreach (ops[i]) begin
      eng_op      op = ops[i];
      line_addr_t line = line_of(op.aw.addr);
      pin_req     r = vkeep2_first_req(env, line, op.t_addr);
      bit         bypass;
      longint     start;
      longint     limit;
      longint     last;
      int         ahead;
      int         rounds;
      if (r == null) begin
        if (!op.is_write || op.is_atomic || op.bresp == AxiRespOkay)
          env.model.error($sformatf("%s: %s: no request of its line sent", why, op.name()));
        continue;
      end
      bypass = r.req.opcode inside {D2hWrInv, D2hItoMWr, D2hWrCur};
      if (op.is_write && !op.is_atomic && op.t_addr + Vkeep2WriteCycles < free_at) begin
        if (!bypass)
          env.model.error($sformatf(
                          "%s: %s, AW at %0d, sent %s at %0d while every way was kept, expected WrInv, ItoMWr or WrCur",
                          why,
                          op.name(),
                          op.t_addr,
                          r.req.opcode.name(),
                          r.time_sent
                          ));
        else if (op.t_end > op.t_addr + Vkeep2WriteCycles - r.time_sent + vkeep2_end_bound(
                env, ops, op, r
            ))
          env.model.error($sformatf(
                          "%s: %s sent without allocation, AW at %0d, B at %0d, bound %0d",
                          why,
                          op.name(),
                          op.t_addr,
                          op.t_end,
                          op.t_addr + Vkeep2WriteCycles - r.time_sent + vkeep2_end_bound(
                              env, ops, op, r
                          )
                          ));
        continue;
      end
      if (!early && vkeep2_allocating(
              r.req.opcode
          ) && r.time_sent < held_from + longint'(RHeldCycles) - 1)
        env.model.error($sformatf(
                        "%s: %s, address at %0d, sent %s at %0d, before cycle %0d of the R hold from %0d",
                        why,
                        op.name(),
                        op.t_addr,
                        r.req.opcode.name(),
                        r.time_sent,
                        RHeldCycles,
                        held_from
                        ));
      start = op.t_addr > free_at ? op.t_addr : free_at;
      ahead = vkeep2_ahead(env, line, start, r.time_sent);
      rounds = (ahead + vkeep2_ways - 1) / vkeep2_ways + 1;
      limit = start + park + longint'(rounds) * round;
      if (r.time_sent > limit)
        env.model.error($sformatf(
                        "%s: %s, address at %0d, sent %s at %0d, bound %0d (R held from %0d, %0d requests of the set ahead)",
                        why,
                        op.name(),
                        op.t_addr,
                        r.req.opcode.name(),
                        r.time_sent,
                        limit,
                        held_from,
                        ahead
                        ));
      last = vkeep2_end_bound(env, ops, op, vkeep2_last_req(env, line, op.t_addr, op.t_end));
      if (op.t_end > last)
        env.model.error($sformatf(
                        "%s: %s done at %0d, %0d cycles after its %s at %0d, bound %0d",
                        why,
                        op.name(),
                        op.t_end,
                        op.t_end - r.time_sent,
                        r.req.opcode.name(),
                        r.time_sent,
                        last
                        ));
    end
  endfunction

  // Requests of a kept line beyond the first wait for the release of R
  static function automatic void vkeep2_refetch_after(tb_env env, int k, longint from, string why);
    pin_req fetches[$];
    longint released = vkeep2_hold_to[vkeep2_kept_hold[k]];
    vkeep2_fetches(env, vkeep2_kept[k], from, fetches);
    for (int n = 1; n < fetches.size(); n++)
    if (fetches[n].time_sent < released)
      env.model.error($sformatf(
                      "%s: line 0x%0h %s at %0d, before port 0 raised R at %0d",
                      why,
                      vkeep2_kept[k],
                      fetches[n].req.opcode.name(),
                      fetches[n].time_sent,
                      released
                      ));
  endfunction

  // ===========================================================================
  // A read filled without a return slot and a read of its set
  // ===========================================================================
  // The partition of every port may allocate way 0 only, and the host answers
  // GO-S and data 20 cycles after each request. Port 0 holds R and presents,
  // with one ID, reads of resident lines H1, X, H2, H3 and H4 (H1 to H4 in
  // other sets of X's bank), so its return slots are full when X is filled.
  // After X's fill port 1, whose R is ready, reads Y of X's set, and 300
  // cycles later port 0 raises R. X keeps its way, so X and Y send one read
  // request each and Y's RdShared follows the release.
  //
  // In the first round Y is port 1's only read, so it is its port's oldest
  // and may be sent as RdCurr instead of waiting (contract rule 3). In the
  // second round port 1 first reads a line that the host holds behind a
  // slow snoop, with Y's ID, so Y is not the oldest and must wait for X.
  static task automatic vkeep2_slotless(tb_env env);
    int         seed = test_seed();
    int         bank = (seed + 1) % int'(NumBanks);
    longint     released;
    eng_op      op;
    vkeep2_tag = Vkeep2TagBase;
    start_up(env);
    vkeep2_host(env, Vkeep2Latency);
    env.set_way_mask(0, 8'h01);

    for (int round = 0; round < 2; round++) begin
      int         set = (4 + 6 * round) % int'(env.cfg.bank_sets);
      line_addr_t x = vkeep2_fresh(env, bank, set);
      line_addr_t y = vkeep2_fresh(env, bank, set);
      line_addr_t hits[4];
      line_addr_t blocked;
      host_txn    blocker;
      eng_op      held_ops[$];
      eng_op      x_op;
      eng_op      y_op;
      eng_op      z_op;
      eng_op      all_ops[$];
      longint     from;
      pin_req     fetches[$];

      // Resident lines in other sets of the bank
      foreach (hits[k]) begin
        hits[k] = vkeep2_fresh(env, bank, (set + 1 + k) % int'(env.cfg.bank_sets));
        env.read_line(0, hits[k], 1, op);
      end
      env.wait_cycles(20);
      from = env.cycle;

      // Port 0 fills its slots ahead of X
      env.ports[0].hold_r = 1;
      x_op = env.ports[0].read_line(x, 1, Vkeep2HeldId);
      held_ops.push_back(env.ports[0].read_line(hits[0], 1, Vkeep2HeldId));
      held_ops.push_back(x_op);
      for (int k = 1; k < 4; k++)
      held_ops.push_back(env.ports[0].read_line(hits[k], 1, Vkeep2HeldId));
      foreach (held_ops[i]) env.ports[0].push(held_ops[i]);
      vkeep2_wait_fill(env, x, from);
      vkeep2_fetches(env, x, from, fetches);
      while (env.cycle < fetches[0].time_sent + 41) env.wait_cycles(1);

      // Y from port 1, in the second round behind a slow read of its ID
      if (round == 1) begin
        blocked = vkeep2_fresh(env, (bank + 1) % int'(NumBanks), set);
        blocker = env.host.snoop(blocked, SnpInv);
        blocker.snoop_delay = Vkeep2BlockCycles;
        z_op = env.ports[1].read_line(blocked, 1, 8'h21);
        env.ports[1].push(z_op);
        env.wait_cycles(4);
      end
      y_op = env.ports[1].read_line(y, 1, 8'h21);
      env.ports[1].push(y_op);
      env.wait_cycles(Vkeep2HoldCycles);
      released = env.cycle;
      env.ports[0].hold_r = 0;

      all_ops = held_ops;
      all_ops.push_back(y_op);
      if (z_op != null) all_ops.push_back(z_op);
      vkeep2_wait_all(env, all_ops, Vkeep2OpLimit, $sformatf("round %0d", round));
      vkeep2_okay(env, all_ops, $sformatf("round %0d", round));
      env.wait_cycles(10);

      $display(
          "[%0d] %s: round %0d, X 0x%0h:%s, Y 0x%0h:%s, R raised at %0d, X read done at %0d, Y at %0d",
          env.cycle, env.test_name, round, x, vkeep2_list(env, x, from), y, vkeep2_list(
          env, y, from), released, x_op.t_end, y_op.t_end);
      vkeep2_expect(env, x, from, 1, 0, $sformatf("round %0d, X", round));
      vkeep2_expect(env, y, from, 1, round == 0, $sformatf("round %0d, Y", round));
      foreach (hits[k])
      vkeep2_expect(env, hits[k], from, 0, 0, $sformatf("round %0d, H%0d", round, k + 1));

      // Y waits for the way until X has been served
      vkeep2_fetches(env, y, from, fetches);
      if (fetches.size() > 0 && fetches[0].req.opcode != D2hRdCurr && fetches[0].time_sent < released)
        env.model.error($sformatf(
                        "round %0d: Y's %s at %0d before port 0 raised R at %0d, while X's line holds the only way",
                        round,
                        fetches[0].req.opcode.name(),
                        fetches[0].time_sent,
                        released
                        ));
      if (round == 1 && y_op.t_end < x_op.t_end)
        env.model.error($sformatf(
                        "round 1: Y answered at %0d, before X at %0d", y_op.t_end, x_op.t_end));
    end
    env.set_way_mask(0, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Sixteen reads of one set with R ready
  // ===========================================================================
  // Ports 0 and 1 each present eight single-line allocating reads with eight
  // IDs, sixteen lines of one set and bank, in the reset configuration. The
  // seed chooses the host's fixed latency in 4 to 64 cycles, and four rounds
  // go to four banks. Each line is requested once. A 2-port build sends 11
  // reads of one set over both ports.
  static task automatic vkeep2_set_reads(tb_env env);
    int seed = test_seed();
    int latency = 4 + (seed * 37 + 11) % 61;
    int reads = env.cfg.num_ports == 2 ? Vkeep2SmallReads : 2 * Vkeep2SetReads;
    int shared = 0;
    int curr = 0;
    vkeep2_tag = Vkeep2TagBase + 100 * seed;
    start_up(env);
    vkeep2_host(env, latency);
    $display("%s: host at %0d cycles, %0d reads per round", env.test_name, latency, reads);
    for (int round = 0; round < Vkeep2SetRounds; round++) begin
      int         bank = (seed + round) % int'(NumBanks);
      int         set = (7 + 5 * seed + 3 * round) % int'(env.cfg.bank_sets);
      longint     from = env.cycle;
      line_addr_t lines[$];
      eng_op      ops[$];
      for (int i = 0; i < reads; i++) begin
        int         port = i % 2;
        line_addr_t line = vkeep2_fresh(env, bank, set);
        eng_op      op = env.ports[port].read_line(line, 1, axi_id_t'(i / 2));
        lines.push_back(line);
        ops.push_back(op);
        env.ports[port].push(op);
      end
      vkeep2_wait_all(env, ops, Vkeep2OpLimit, $sformatf("round %0d", round));
      vkeep2_okay(env, ops, $sformatf("round %0d", round));
      env.wait_cycles(10);
      foreach (lines[i]) begin
        vkeep2_expect(env, lines[i], from, 1, 1, $sformatf("round %0d, read %0d", round, i));
        shared += vkeep2_count(env, lines[i], from, D2hRdShared);
        curr += vkeep2_count(env, lines[i], from, D2hRdCurr);
      end
      $display("[%0d] %s: round %0d, bank %0d set %0d: RdShared %0d, RdCurr %0d so far", env.cycle,
               env.test_name, round, bank, set, shared, curr);
    end
    if (env.host.snoops_sent != 0)
      env.model.error($sformatf("%0d snoops sent, none expected", env.host.snoops_sent));
    env.measure({env.test_name, "_rdshared"}, real'(shared));
    env.measure({env.test_name, "_rdcurr"}, real'(curr));
    env.finish();
  endtask

  // ===========================================================================
  // Port 0 holding R for good over kept lines
  // ===========================================================================
  // Port 0 reads resident lines H1 to H4 of other sets with R ready, holds R
  // and presents with one ID H1, the lines K of the set and H2 to H4, so
  // that the fills of K find no return slot
  static task automatic vkeep2_keep(tb_env env, int count);
    line_addr_t hits[4];
    eng_op      kept_ops[$];
    eng_op      op;
    longint     from;
    foreach (hits[k]) begin
      hits[k] = vkeep2_fresh(env, vkeep2_bank, (vkeep2_set + 1 + k) % int'(env.cfg.bank_sets));
      env.read_line(0, hits[k], 1, op);
    end
    env.wait_cycles(20);
    from = env.cycle;
    env.ports[0].hold_r = 1;
    op = env.ports[0].read_line(hits[0], 1, Vkeep2HeldId);
    env.ports[0].push(op);
    vkeep2_held_ops.push_back(op);
    for (int k = 0; k < count; k++) begin
      line_addr_t line = vkeep2_fresh(env, vkeep2_bank, vkeep2_set);
      op = env.ports[0].read_line(line, 1, Vkeep2HeldId);
      env.ports[0].push(op);
      vkeep2_held_ops.push_back(op);
      vkeep2_kept.push_back(line);
      vkeep2_kept_hold.push_back(vkeep2_hold_from.size());
      kept_ops.push_back(op);
    end
    for (int k = 1; k < 4; k++) begin
      op = env.ports[0].read_line(hits[k], 1, Vkeep2HeldId);
      env.ports[0].push(op);
      vkeep2_held_ops.push_back(op);
    end
    foreach (kept_ops[k]) vkeep2_wait_fill(env, line_of(kept_ops[k].aw.addr), from);
    env.wait_cycles(10);
    foreach (kept_ops[k])
      if (kept_ops[k].done)
        env.model.error($sformatf("%s answered while port 0 holds R", kept_ops[k].name()));
    if (vkeep2_r_since[0] < 0)
      $fatal(1, "[%0d] %s: port 0 holds no line on R", env.cycle, env.test_name);
    vkeep2_hold_from.push_back(vkeep2_r_since[0]);
    vkeep2_hold_to.push_back(Never);
    $display(
        "[%0d] %s: %0d lines kept, port 0 R held from %0d, kept ways free for other misses from %0d",
        env.cycle, env.test_name, count, vkeep2_hold_from[$], vkeep2_free_at(vkeep2_hold_from[$]));
  endtask

  // Allocating reads of new lines of the set from every other port, all
  // answered while port 0 holds R
  static task automatic vkeep2_press(tb_env env, string why);
    eng_op  ops[$];
    longint from = env.cycle;
    for (int p = 1; p < env.ports.size(); p++)
      for (int k = 0; k < Vkeep2PressReads; k++) begin
        eng_op op = env.ports[p].read_line(
            vkeep2_fresh(env, vkeep2_bank, vkeep2_set), 1, vkeep2_id(env, p)
        );
        env.ports[p].push(op);
        ops.push_back(op);
      end
    vkeep2_wait_all(env, ops, Vkeep2OpLimit, why);
    vkeep2_okay(env, ops, why);
    env.wait_cycles(10);
    vkeep2_check_set(env, ops, vkeep2_hold_from[$], vkeep2_kind == Vkeep2Snoop, why);
    foreach (ops[i]) begin
      vkeep2_check_causes(env, line_of(ops[i].aw.addr), ops[i].port, from, why);
      vkeep2_other_ops.push_back(ops[i]);
    end
    $display("[%0d] %s: %s, %0d reads of the set answered in %0d cycles while port 0 holds R",
             env.cycle, env.test_name, why, ops.size(), env.cycle - from);
  endtask

  static task automatic vkeep2_release(tb_env env);
    vkeep2_hold_to[vkeep2_hold_to.size()-1] = env.cycle;
    env.ports[0].hold_r = 0;
    vkeep2_wait_all(env, vkeep2_held_ops, Vkeep2OpLimit, "port 0 after R released");
    vkeep2_okay(env, vkeep2_held_ops, "port 0 after R released");
    env.wait_cycles(10);
  endtask

  // Writes and atomics of the kept lines from the other ports. The first
  // write of each line upgrades it, after which every write and atomic hits
  // an M line. A partial write hit is held to the bound of the Interface
  // Specification, section "Bounds under contention", at W = 1 and N the
  // number of other ports writing the line in the round.
  static task automatic vkeep2_writes(tb_env env);
    int     total = 0;
    int     weights = env.ports.size();
    longint worst_partial = 0;
    longint worst_full = 0;
    longint worst_atomic = 0;
    eng_op  ops[$];
    string  why = "writes of the kept lines";

    // Upgrades
    ops.push_back(env.ports[1].write_bytes(vkeep2_kept[0], tb_rand::line(), '1, 1, vkeep2_id(env, 1)
                  ));
    ops.push_back(env.ports[1].write_bytes(
                  vkeep2_kept[1], tb_rand::line(), vfill_partial_mask(), 1, vkeep2_id(env, 1)));
    foreach (ops[i]) env.ports[1].push(ops[i]);
    vkeep2_wait_all(env, ops, Vkeep2OpLimit, "upgrade writes of the kept lines");
    vkeep2_okay(env, ops, "upgrade writes of the kept lines");
    foreach (ops[i]) vkeep2_other_ops.push_back(ops[i]);
    $display("[%0d] %s: upgrade writes of the kept lines done in %0d and %0d cycles", env.cycle,
             env.test_name, ops[0].t_end - ops[0].t_addr, ops[1].t_end - ops[1].t_addr);

    // Rounds of hits, writes in even rounds and one atomic per line in odd ones
    for (int round = 0; round < Vkeep2WriteRounds; round++) begin
      int writers[2];
      writers = '{0, 0};
      ops.delete();
      for (int p = 1; p < env.ports.size(); p++) begin
        int         which = p % 2;
        line_addr_t line = vkeep2_kept[which];
        eng_op      op;
        if (round % 2 == 1) begin
          if (writers[which] > 0 || (p - 1) / 2 != (round / 2) % ((env.ports.size()) / 2)) continue;
          op = vkeep2_atomic(env, p, line);
        end else if (tb_rand::chance(70)) begin
          op = env.ports[p].write_bytes(line, tb_rand::line(), vfill_partial_mask(), 1,
                                        vkeep2_id(env, p));
        end else begin
          op = env.ports[p].write_bytes(line, tb_rand::line(), '1, 1, vkeep2_id(env, p));
        end
        if (op.is_write) writers[which]++;
        env.ports[p].push(op);
        ops.push_back(op);
      end
      vkeep2_wait_all(env, ops, Vkeep2OpLimit, $sformatf("%s, round %0d", why, round));
      foreach (ops[i]) begin
        eng_op  op = ops[i];
        longint took = op.t_end - op.t_addr;
        int     others = writers[op.port%2] - 1;
        int     bound = 16 + (18 * others + weights + 2);
        bit     partial = op.is_write && !op.is_atomic && (op.wstrb[0] != '1 || op.wstrb[1] != '1);
        total++;
        vkeep2_other_ops.push_back(op);
        if (op.is_atomic) begin
          if (took > worst_atomic) worst_atomic = took;
          if (op.bresp != AxiRespOkay)
            env.model.error($sformatf("%s: atomic hit answered %s", op.name(), op.bresp.name()));
          continue;
        end
        if (!op.is_write) continue;
        expect_resp(env, op, AxiRespOkay, why);
        if (!partial) begin
          if (took > worst_full) worst_full = took;
          continue;
        end
        if (took > worst_partial) worst_partial = took;
        if (took > longint'(bound))
          env.model.error($sformatf(
                          "%s: partial write hit of a kept line, AW at %0d to B at %0d, %0d cycles, bound %0d (N = %0d, T = %0d)",
                          op.name(),
                          op.t_addr,
                          op.t_end,
                          took,
                          bound,
                          others,
                          weights
                          ));
      end
    end
    $display(
        "[%0d] %s: %0d accesses of the kept lines while port 0 holds R, AW to B worst: partial %0d, full %0d, atomic %0d cycles",
        env.cycle, env.test_name, total, worst_partial, worst_full, worst_atomic);
    env.measure({env.test_name, "_partial"}, real'(worst_partial));
  endtask

  // Flushes of the partition and of everything, each beside kept lines
  static task automatic vkeep2_flush(tb_env env, flush_cmd_e cmd);
    longint last_busy;
    longint done_at;
    longint from = env.cycle;
    env.model.noalloc_window = 1;
    env.start_flush(cmd, 0, '0);
    env.wait_flush(last_busy, done_at, Vkeep2FlushLimit);
    env.model.noalloc_window = 0;
    $display("[%0d] %s: %s beside %0d kept lines done after %0d cycles", env.cycle, env.test_name,
             cmd.name(), vkeep2_kept.size(), done_at - from);
    env.measure({env.test_name, "_", cmd.name()}, real'(done_at - from));
  endtask

  // Reads, writes and atomics of new lines of the set from the other ports,
  // a few open on each port, all answered while port 0 holds R
  static task automatic vkeep2_misses(tb_env env);
    eng_op  ops[$];
    int     issued[MaxPorts];
    int     kinds[4] = '{0, 0, 0, 0};
    int     slverr = 0;
    longint from = env.cycle;
    string  why = "misses of a set of kept ways";
    foreach (issued[p]) issued[p] = 0;
    forever begin
      bit busy = 0;
      for (int p = 1; p < env.ports.size(); p++) begin
        int open = 0;
        foreach (ops[i]) if (ops[i].port == p && !ops[i].done) open++;
        if (issued[p] < Vkeep2MissOps) busy = 1;
        if (issued[p] < Vkeep2MissOps && open < Vkeep2MissOpen && tb_rand::chance(30)) begin
          line_addr_t  line = vkeep2_fresh(env, vkeep2_bank, vkeep2_set);
          int unsigned pick = tb_rand::below(100);
          eng_op       op;
          if (pick < 40) op = env.ports[p].read_line(line, 1, vkeep2_id(env, p));
          else if (pick < 65)
            op = env.ports[p].write_bytes(
                line, tb_rand::line(), vfill_partial_mask(), 1, vkeep2_id(env, p)
            );
          else if (pick < 85)
            op = env.ports[p].write_bytes(line, tb_rand::line(), '1, 1, vkeep2_id(env, p));
          else op = vkeep2_atomic(env, p, line);
          env.ports[p].push(op);
          ops.push_back(op);
          issued[p]++;
        end
      end
      if (!busy) break;
      if (env.cycle - from > longint'(Vkeep2OpLimit)) begin
        env.report_outstanding();
        $fatal(1, "[%0d] %s: %s: accesses still waiting to be issued after %0d cycles", env.cycle,
               env.test_name, why, Vkeep2OpLimit);
      end
      env.wait_cycles(1);
    end
    vkeep2_wait_all(env, ops, Vkeep2OpLimit, why);
    env.wait_cycles(10);
    vkeep2_check_set(env, ops, vkeep2_hold_from[$], 0, why);
    foreach (ops[i]) begin
      eng_op      op = ops[i];
      line_addr_t line = line_of(op.aw.addr);
      vkeep2_other_ops.push_back(op);
      if (op.is_atomic) begin
        kinds[3]++;
        // an atomic waits for a way, as the keeping port's oldest line has its data
        if (op.bresp == AxiRespSlvErr) slverr++;
        if (op.bresp != AxiRespOkay)
          env.model.error($sformatf("%s: %s: B %s", why, op.name(), op.bresp.name()));
      end else if (op.is_write) begin
        kinds[1]++;
        expect_resp(env, op, AxiRespOkay, why);
      end else begin
        kinds[0]++;
        expect_resp(env, op, AxiRespOkay, why);
        vkeep2_check_causes(env, line, op.port, from, why);
      end
    end
    $display(
        "[%0d] %s: %0d reads, %0d writes and %0d atomics (%0d SLVERR) of the set answered in %0d cycles while port 0 holds R",
        env.cycle, env.test_name, kinds[0], kinds[1], kinds[3], slverr, env.cycle - from);
  endtask

  // Snoops of the kept lines while port 0 holds R
  static task automatic vkeep2_snoops(tb_env env, ref longint worst, ref longint snooped);
    host_txn invalidate = env.host.snoop(vkeep2_kept[0], SnpInv);
    host_txn share = env.host.snoop(vkeep2_kept[1], SnpData);
    host_txn both[2] = '{invalidate, share};
    expect_snoop(env, invalidate, MesiS, MesiI, 0, "SnpInv of a kept line");
    expect_snoop(env, share, MesiS, MesiS, 0, "SnpData of a kept line");
    snooped = invalidate.t_snoop;
    foreach (both[k]) begin
      longint took = both[k].t_rsp - both[k].t_snoop;
      if (took > worst) worst = took;
      if (took > longint'(Vkeep2SnoopBound))
        env.model.error($sformatf(
                        "%s of kept line 0x%0h at %0d answered at %0d, %0d cycles, bound %0d",
                        both[k].snp_op.name(),
                        both[k].addr,
                        both[k].t_snoop,
                        both[k].t_rsp,
                        took,
                        Vkeep2SnoopBound
                        ));
    end
  endtask

  // SnpInv of the second kept line once its way counts as not kept, after
  // the reads of the set have used the way that the first snoops freed
  static task automatic vkeep2_late_snoop(tb_env env, ref longint worst, ref longint snooped);
    host_txn invalidate;
    longint  took;
    while (env.cycle < vkeep2_free_at(vkeep2_hold_from[$]) + Vkeep2ParkCycles) env.wait_cycles(1);
    invalidate = env.host.snoop(vkeep2_kept[1], SnpInv);
    expect_snoop(env, invalidate, MesiS, MesiI, 0, "SnpInv of a kept line after the R hold");
    snooped = invalidate.t_snoop;
    took = invalidate.t_rsp - invalidate.t_snoop;
    if (took > worst) worst = took;
    if (took > longint'(Vkeep2SnoopBound))
      env.model.error($sformatf(
                      "SnpInv of kept line 0x%0h at %0d, R held since %0d, answered at %0d, %0d cycles, bound %0d",
                      invalidate.addr,
                      invalidate.t_snoop,
                      vkeep2_hold_from[$],
                      invalidate.t_rsp,
                      took,
                      Vkeep2SnoopBound
                      ));
  endtask

  // Every allowed way of the set (two) is kept for port 0, whose R stays low
  // until the checks of the kind have run. In each kind the other ports also
  // read new lines of the set. Their misses wait until port 0 has held R for
  // RHeldCycles cycles, when the kept ways become ordinary victims, and then
  // complete within the bounds of vkeep2_check_set. A kept line is requested
  // again only with a cause of the reference model between, such as those
  // misses taking it as a victim (Interface Specification, section GO
  // outcomes), and only after R is raised.
  //
  // keep_held_writes: writes (full and partial) and atomics of the kept lines
  // from the other ports complete, the partial write hits within their bound.
  // keep_held_flush: a flush of the partition, and then one of everything,
  // each beside kept lines of its own, ends, and each kept read is answered
  // after R is raised.
  // keep_held_misses: reads, writes and atomics that miss in the set
  // complete. A write is sent at once without allocation while every way
  // is kept, and the atomics wait for a way and end OKAY, as port 0's oldest
  // line has its data (Interface Specification, section GO outcomes). A
  // port's oldest read may still leave as RdCurr where another port keeps a
  // line of the set for a moment.
  // keep_held_snoop: SnpInv and SnpData of kept lines are answered within 40
  // cycles, and so is a SnpInv of the second line once R has been held for
  // RHeldCycles cycles. The read of each invalidated line sends a new
  // request.
  static task automatic vkeep2_held(tb_env env, int kind);
    int     seed = test_seed();
    longint from;
    longint snooped = 0;
    longint snooped_late = 0;
    longint worst_snoop = 0;
    vkeep2_tag  = Vkeep2TagBase + 1000 + 100 * seed;
    vkeep2_bank = seed % int'(NumBanks);
    vkeep2_set  = (9 + 7 * seed) % int'(env.cfg.bank_sets);
    vkeep2_held_ops.delete();
    vkeep2_kept.delete();
    vkeep2_other_ops.delete();
    vkeep2_kept_hold.delete();
    vkeep2_hold_from.delete();
    vkeep2_hold_to.delete();
    vkeep2_kind = kind;
    vkeep2_ways = 2;
    env.hang_limit = 100000;
    start_up(env);
    vkeep2_watch_start(env);
    vkeep2_host(env, Vkeep2Latency);
    env.set_way_mask(0, 8'h03);
    $display("%s: bank %0d set %0d, ways 0x03, host at %0d cycles", env.test_name, vkeep2_bank,
             vkeep2_set, Vkeep2Latency);
    from = env.cycle;
    vkeep2_keep(env, 2);

    case (kind)
      Vkeep2Writes: begin
        vkeep2_writes(env);
        vkeep2_press(env, "reads of the set after the writes");
      end
      Vkeep2Flush: begin
        vkeep2_press(env, "reads of the set before the partition flush");
        vkeep2_flush(env, FlushPartition);
        vkeep2_release(env);
        vkeep2_keep(env, 2);
        vkeep2_press(env, "reads of the set before the flush of everything");
        vkeep2_flush(env, FlushAll);
        vkeep2_release(env);
        vkeep2_keep(env, 2);
        vkeep2_press(env, "reads of the set after the flushes");
      end
      Vkeep2Misses: vkeep2_misses(env);
      default: begin
        vkeep2_snoops(env, worst_snoop, snooped);
        vkeep2_press(env, "reads of the set after the snoops");
        vkeep2_late_snoop(env, worst_snoop, snooped_late);
      end
    endcase
    vkeep2_release(env);

    // Requests of the kept lines
    foreach (vkeep2_kept[k])
      $display(
          "%s: kept line 0x%0h:%s",
          env.test_name,
          vkeep2_kept[k],
          vkeep2_list(
              env, vkeep2_kept[k], from
          )
      );
    foreach (vkeep2_kept[k]) begin
      string why = $sformatf("kept line %0d", k);
      vkeep2_check_causes(env, vkeep2_kept[k], 0, from, why);
      vkeep2_refetch_after(env, k, from, why);
      if (kind == Vkeep2Snoop && k < 2 && vkeep2_count(
              env, vkeep2_kept[k], k == 0 ? snooped : snooped_late, D2hRdShared
          ) + vkeep2_count(
              env, vkeep2_kept[k], k == 0 ? snooped : snooped_late, D2hRdCurr
          ) == 0)
        env.model.error(
            $sformatf(
            "%s: no new request after the SnpInv at %0d", why, k == 0 ? snooped : snooped_late));
    end
    vkeep2_watching = 0;
    if (kind == Vkeep2Snoop) env.measure({env.test_name, "_snoop"}, real'(worst_snoop));
    env.set_way_mask(0, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_vkeep2_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "keep_slotless_read": vkeep2_slotless(env);
      "keep_set_reads":     vkeep2_set_reads(env);
      "keep_held_writes":   vkeep2_held(env, Vkeep2Writes);
      "keep_held_flush":    vkeep2_held(env, Vkeep2Flush);
      "keep_held_misses":   vkeep2_held(env, Vkeep2Misses);
      "keep_held_snoop":    vkeep2_held(env, Vkeep2Snoop);
      default:              found = 0;
    endcase
  endtask
