// -----------------------------------------------------------------------------
// tests_boundary.svh : races at the registered unit boundaries
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int BoundarySnoopBound = 40;
  localparam int BoundaryOffsets = 4;
  localparam int BoundaryTimings = 3;
  localparam int BoundaryGaps = 10;

  // First request of an opcode for the line at or after a history position
  static function automatic pin_req first_req_from(tb_env env, line_addr_t line,
                                                   d2h_req_opcode_e op, int from);
    for (int i = from; i < env.model.req_history.size(); i++)
    if (env.model.req_history[i].req.addr == line && env.model.req_history[i].req.opcode == op)
      return env.model.req_history[i];
    return null;
  endfunction

  // ===========================================================================
  // GO and snoop to one line in adjacent cycles
  // ===========================================================================
  // The data comes before the GO or with it, so the tracker's F2 falls close to
  // the snoop's T2. In the third timing the GO comes 1 to 6 cycles ahead of the
  // data and the snoop follows the data by the offset, which moves the F2 across
  // the snoop's T2 from the other side.
  static task automatic t_go_snoop_adjacent(tb_env env);
    h2d_snp_opcode_e snoop_op = (test_seed() % 2 == 1) ? SnpInv : SnpData;
    int              cases = 0;
    longint          worst = 0;
    start_up(env);
    env.cfg.fixed_lat = 30;

    for (int kind = 0; kind < 2; kind++) begin
      for (int timing = 0; timing < BoundaryTimings; timing++) begin
        for (int offset = 0; offset < BoundaryOffsets; offset++) begin
          int         index = (kind * BoundaryTimings + timing) * BoundaryOffsets + offset;
          line_addr_t line = line_at(env, index % 4, 10 + index, 60 + test_seed());
          line_t      data = tb_rand::line();
          mask_t      mask = (mask_t'(tb_rand::next()) & 64'h00ff_ffff_ffff_ff00) | 64'h0100;
          mesi_e      granted = (kind == 0) ? MesiS : MesiM;
          mesi_e      expect_final;
          eng_op      op;
          host_txn    t;
          pin_req     r;
          longint     latency;
          int         history = env.model.req_history.size();

          // Setup of the host for this case
          env.cfg.fixed_latency          = (timing == 1);
          env.cfg.order_mode             = (timing == 0) ? 2 : (timing == 1) ? 0 : 1;
          env.host.snoop_after_go        = 1;
          env.host.snoop_after_go_op     = snoop_op;
          env.host.snoop_after_go_states = (kind == 0) ? 5'b00010 : 5'b01100;
          env.host.snoop_after_go_delay  = offset;
          env.host.snoop_after_go_txn    = null;

          // RdShared for a read, RdOwn for a partial write
          if (kind == 0) begin
            env.read_line(0, line, 1, op);
            expect_resp(env, op, AxiRespOkay, "read before the snoop");
          end else begin
            op = env.port_agent(port_of(env, 2)).write_bytes(line, data, mask, 1, 8'h21);
            env.port_agent(port_of(env, 2)).push(op);
            env.wait_op(op);
            expect_resp(env, op, AxiRespOkay, "write before the snoop");
          end
          env.wait_cycles(offset + 4);
          t = env.host.snoop_after_go_txn;
          if (t == null) begin
            env.model.error($sformatf(
                            "line 0x%0h offset %0d: no snoop followed the GO", line, offset));
            continue;
          end
          env.wait_txn(t);

          // Snoop offset from the GO at the pins
          r = first_req_from(env, line, (kind == 0) ? D2hRdShared : D2hRdOwn, history);
          if (r == null || !r.go_seen)
            env.model.error($sformatf("line 0x%0h: no GO seen for the request", line));
          else if (timing == 2 && t.t_snoop <= r.time_go)
            env.model.error($sformatf("line 0x%0h: snoop sent ahead of the GO", line));
          else if (timing != 2 && t.t_snoop - r.time_go != longint'(offset))
            env.model.error($sformatf(
                            "line 0x%0h: snoop sent %0d cycles after the GO, expected %0d",
                            line,
                            t.t_snoop - r.time_go,
                            offset
                            ));

          // Answer as after the GO, within the bound
          env.model.snoop_final(snoop_op, granted, expect_final);
          expect_snoop(env, t, granted, expect_final, granted == MesiM, $sformatf(
                       "snoop %0d cycles after the GO", offset));
          latency = env.model.snoop_latency[env.model.snoop_latency.size()-1];
          if (latency > worst) worst = latency;
          if (latency > longint'(BoundarySnoopBound))
            env.model.error($sformatf(
                            "line 0x%0h offset %0d: snoop answered after %0d cycles, bound %0d",
                            line,
                            offset,
                            latency,
                            BoundarySnoopBound
                            ));
          if (kind == 1 && t.rsp.fwd_data) begin
            host_line seen = env.host.get_line(line);
            for (int b = 0; b < 64; b++)
            if (mask[b] && seen.mem[b*8+:8] !== data[b*8+:8])
              env.model.error($sformatf(
                              "line 0x%0h byte %0d: forwarded data lacks the write", line, b));
          end

          // Read back through the host's copy
          env.read_line(1, line, 1, op);
          cases++;
        end
      end
    end

    env.host.snoop_after_go       = 0;
    env.host.snoop_after_go_delay = 0;
    env.cfg.fixed_latency         = 0;
    if (cases != 2 * BoundaryTimings * BoundaryOffsets)
      env.model.error($sformatf(
                      "only %0d of %0d cases ran", cases, 2 * BoundaryTimings * BoundaryOffsets));
    $display("go_snoop_adjacent: %s, %0d cases, worst snoop answer %0d cycles", snoop_op.name(),
             cases, worst);
    env.finish();
  endtask

  // ===========================================================================
  // Completion into the reserve slot
  // ===========================================================================
  // Five hits of one ID follow a non-cacheable read of that ID. Three of them take
  // the free slots and wait on R behind the read, so its completion must take the
  // reserve at its first delivery and never be sent back for want of a slot.
  static task automatic t_completion_reserve_slot(tb_env env);
    int hits = 5;
    start_up(env);
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = 80;

    for (int round = 0; round < 4; round++) begin
      line_addr_t      first = line_at(env, round % 4, 30 + round, 90);
      d2h_req_opcode_e expected = (round % 2 == 0) ? D2hRdCurr : D2hRdShared;
      axi_id_t         id = axi_id_t'(5 + round);
      line_addr_t      lines[$];
      eng_op           ops[$];
      eng_op           op;
      longint          from;

      // Lines of the hits, cached beforehand
      for (int k = 0; k < hits; k++) begin
        lines.push_back(line_at(env, (round + k + 1) % 4, 40 + round, 91 + k));
        env.read_line(0, lines[k], 1, op);
      end
      env.wait_cycles(20);

      // Non-cacheable read, then the hits with the same ID
      env.cfg.go_i_pct = (expected == D2hRdShared) ? 100 : 0;
      from = env.cycle;
      ops.push_back(env.port_agent(0).read_line(first, expected == D2hRdShared, id));
      foreach (lines[k]) ops.push_back(env.port_agent(0).read_line(lines[k], 1, id));
      foreach (ops[k]) env.port_agent(0).push(ops[k]);
      foreach (ops[k]) env.wait_op(ops[k]);
      env.cfg.go_i_pct = 0;

      // One host request, and the hits behind it on R
      foreach (ops[k]) expect_resp(env, ops[k], AxiRespOkay, "read of the completion case");
      if (reqs_any(env, first, from) != 1 || reqs_on(env, first, from, expected) != 1)
        env.model.error($sformatf(
                        "line 0x%0h: %0d requests (%0d %s) for one non-cacheable read",
                        first,
                        reqs_any(
                            env, first, from
                        ),
                        reqs_on(
                            env, first, from, expected
                        ),
                        expected.name()
                        ));
      foreach (lines[k]) begin
        if (reqs_any(env, lines[k], from) != 0)
          env.model.error($sformatf("line 0x%0h: a cached line was fetched again", lines[k]));
        if (ops[k+1].t_first < ops[0].t_first)
          env.model.error($sformatf(
                          "line 0x%0h: hit left R ahead of the older read of its ID", lines[k]));
      end
      $display("completion_reserve_slot: round %0d %s, AR to first R beat %0d cycles", round,
               expected.name(), ops[0].t_first - ops[0].t_addr);
    end

    env.cfg.fixed_latency = 0;
    env.finish();
  endtask

  // ===========================================================================
  // Completions of a port whose R channel is held
  // ===========================================================================
  // Port 0 holds RREADY low with every return slot full while its non-cacheable
  // read completes. Snoops parked on the fills of port 1 must
  // still be answered within the bound, because the fill lane may never wait
  // for an engine's R channel.
  static task automatic t_completion_rready_held(tb_env env);
    line_addr_t held[$];
    eng_op      ops[$];
    eng_op      op;
    longint     worst = 0;
    int         snoops = 0;
    longint     from;
    line_addr_t first = line_at(env, 1, 50, 120);
    eng_agent   engine = env.port_agent(0);
    start_up(env);
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = 30;

    // Lines that port 0 will hit
    for (int k = 0; k < 6; k++) begin
      held.push_back(line_at(env, k % 4, 52 + k, 121));
      env.read_line(0, held[k], 1, op);
    end
    env.wait_cycles(20);

    // R held, the non-cacheable read issued, then the hits that fill the slots
    engine.hold_r = 1;
    from = env.cycle;
    ops.push_back(env.port_agent(0).read_line(first, 0, 8'h1f));
    env.port_agent(0).push(ops[0]);
    wait_count(env, D2hRdCurr, count_of(env, D2hRdCurr) + 1);
    foreach (held[k]) ops.push_back(env.port_agent(0).read_line(held[k], 1, axi_id_t'(16 + k)));
    for (int k = 1; k < ops.size(); k++) env.port_agent(0).push(ops[k]);

    // Snoops parked on the fills of port 1
    for (int k = 0; k < 12; k++) begin
      line_addr_t line = line_at(env, k % 4, 10 + k, 122);
      host_txn    t;
      longint     latency;
      env.cfg.order_mode             = 2;
      env.cfg.fixed_latency          = (k % 2 == 0);
      env.host.snoop_after_go        = 1;
      env.host.snoop_after_go_op     = (k % 3 == 0) ? SnpData : SnpInv;
      env.host.snoop_after_go_states = 5'b00010;
      env.host.snoop_after_go_delay  = k % 4;
      env.host.snoop_after_go_txn    = null;
      env.read_line(1, line, 1, op);
      env.wait_cycles(8);
      t = env.host.snoop_after_go_txn;
      if (t == null) begin
        env.model.error($sformatf("line 0x%0h: no snoop followed the GO", line));
        continue;
      end
      env.wait_txn(t, 400);
      latency = env.model.snoop_latency[env.model.snoop_latency.size()-1];
      if (latency > worst) worst = latency;
      if (latency > longint'(BoundarySnoopBound))
        env.model.error($sformatf(
                        "line 0x%0h: snoop answered after %0d cycles with port 0's R held, bound %0d",
                        line,
                        latency,
                        BoundarySnoopBound
                        ));
      snoops++;
    end
    env.host.snoop_after_go       = 0;
    env.host.snoop_after_go_delay = 0;
    env.cfg.fixed_latency         = 1;

    // R released, every read of port 0 served
    if (ops[0].done) env.model.error("the non-cacheable read finished while R was held");
    $display("completion_rready_held: %0d snoops, worst answer %0d cycles, %0d RdCurr while R held",
             snoops, worst, reqs_on(env, first, from, D2hRdCurr));
    engine.hold_r = 0;
    foreach (ops[k]) begin
      env.wait_op(ops[k]);
      expect_resp(env, ops[k], AxiRespOkay, "read of port 0 after R was released");
    end
    env.cfg.fixed_latency = 0;
    env.finish();
  endtask

  // ===========================================================================
  // Snoop and GO_WritePull of an eviction entry in adjacent cycles
  // ===========================================================================
  // The GO_WritePull of a DirtyEvict entry reaches the pins from 2 cycles ahead
  // of the snoop's H2D Req to 8 cycles after it. A snoop answered from the
  // entry forwards the line, so the pull data must then carry the stale flag.
  // A gap of one cycle is left out, because the host model decides its GO a
  // cycle before sending it and may not snoop the line in between.
  static task automatic t_snoop_evict_pull_adjacent(tb_env env);
    int part = part_of(env, 2);
    int from_entry = 0;
    int cases = 0;
    start_up(env);
    env.set_port_part(0, part);
    env.set_way_mask(part, 8'h01);
    env.host.hold_evict_cycles = 2000;
    env.cfg.split_pull_pct     = 0;

    for (int round = 0; round < 2 * BoundaryGaps; round++) begin
      int         target = (round % BoundaryGaps < 3) ? round % BoundaryGaps - 2 : round % BoundaryGaps - 1;
      h2d_snp_opcode_e snoop_op = (round < BoundaryGaps) ? SnpInv : SnpData;
      line_addr_t victim = line_at(env, round % 4, 20 + round, 140);
      line_addr_t next = line_at(env, round % 4, 20 + round, 141);
      eng_op      op;
      pin_req     r;
      host_txn    t;
      host_txn    evict;
      longint     gap;

      // Dirty victim held in the eviction buffer
      op = env.port_agent(0).write_bytes(victim, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1,
                                         1, 8'h31);
      run_op(env, 0, op);
      op = env.port_agent(0).write_bytes(next, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1,
                                         8'h32);
      run_op(env, 0, op);
      r = last_req(env, victim, D2hDirtyEvict);
      if (r == null || r.go_seen) begin
        env.model.error($sformatf("line 0x%0h: no DirtyEvict waiting for its GO", victim));
        continue;
      end

      // GO_WritePull gap cycles after the snoop, or ahead of it when negative
      evict = null;
      foreach (env.host.arrive_q[i])
      if (env.host.arrive_q[i].addr == victim && env.host.arrive_q[i].req.opcode == D2hDirtyEvict)
        evict = env.host.arrive_q[i];
      if (evict == null) begin
        env.model.error($sformatf("line 0x%0h: eviction not held by the host", victim));
        continue;
      end
      env.cfg.fixed_latency = 1;
      env.cfg.fixed_lat     = 0;
      if (target >= 2) begin
        t = env.host.snoop_now(victim, snoop_op);
        while (t.t_snoop == 0) env.wait_cycles(1);
        while (env.cycle < t.t_snoop + longint'(target) - 1) env.wait_cycles(1);
        evict.t_arrive = env.cycle;
      end else begin
        evict.t_arrive = env.cycle;
        env.wait_cycles(1 - target);
        t = env.host.snoop_now(victim, snoop_op);
        while (t.t_snoop == 0) env.wait_cycles(1);
      end
      env.wait_txn(t, 400);
      env.wait_txn(evict, 400);
      env.cfg.fixed_latency = 0;

      // Stale pull behind data forwarded from the entry
      gap = r.time_go - t.t_snoop;
      if (gap != longint'(target))
        env.model.error(
            $sformatf(
            "line 0x%0h: GO_WritePull %0d cycles after the snoop, expected %0d", victim, gap, target
            ));
      if (t.rsp.prior_state == MesiM) begin
        from_entry++;
        if (!t.rsp.fwd_data || !r.pull_stale)
          env.model.error($sformatf(
                          "line 0x%0h: snoop answered M with fwd %0b, pull %0d cycles later stale %0b",
                          victim,
                          t.rsp.fwd_data,
                          gap,
                          r.pull_stale
                          ));
      end
      $display(
          "snoop_evict_pull_adjacent: %s, GO_WritePull %0d cycles after the snoop, answered %s->%s, stale %0b",
          t.snp_op.name(), gap, mesi_name(t.rsp.prior_state), mesi_name(t.rsp.final_state),
          r.pull_stale);
      env.read_line(1, victim, 1, op);
      cases++;
    end

    env.host.hold_evict_cycles = 0;
    env.set_way_mask(part, 8'hff);
    if (cases != 2 * BoundaryGaps)
      env.model.error($sformatf("only %0d of %0d cases ran", cases, 2 * BoundaryGaps));
    if (from_entry == 0) env.model.error("no snoop was answered from the eviction entry");
    env.finish();
  endtask

  // ===========================================================================
  // Last eviction entries of a partition taken in adjacent cycles
  // ===========================================================================
  // Partition A fills the eviction buffer up to B's reserve while the host holds
  // every eviction. Each entry then freed alone wakes misses of A parked in all
  // four banks, which race for it in adjacent cycles. A must never hold more than
  // the unreserved entries, and B must still get its reserve.
  static function automatic int boundary_live_evictions(tb_env env, int first_set, int sets);
    int live = 0;
    foreach (env.model.reqs[c]) begin
      pin_req r = env.model.reqs[c];
      int     set = int'((r.req.addr / line_addr_t'(NumBanks)) % line_addr_t'(env.cfg.bank_sets));
      if (r.req.opcode inside {D2hDirtyEvict, D2hCleanEvict} && set >= first_set &&
          set < first_set + sets)
        live++;
    end
    return live;
  endfunction

  static task automatic boundary_release_eviction(tb_env env, int first_set, int sets);
    foreach (env.host.arrive_q[i]) begin
      host_txn t = env.host.arrive_q[i];
      int      set = int'((t.addr / line_addr_t'(NumBanks)) % line_addr_t'(env.cfg.bank_sets));
      if (t.req.opcode inside {D2hDirtyEvict, D2hCleanEvict} && set >= first_set &&
          set < first_set + sets && t.t_arrive > env.cycle) begin
        t.t_arrive = env.cycle;
        return;
      end
    end
  endtask

  static task automatic t_evict_reserve_burst(tb_env env);
    int     part_a = part_of(env, 1);
    int     part_b = part_of(env, 2);
    int     reserve = 2;
    int     peak_a = 0;
    int     released = 0;
    int     b_early = 0;
    int     refills = 0;
    bit     watching = 1;
    longint b_start;
    longint one_start;
    eng_op  ops[$];
    int     owners[$];
    if (env.cfg.num_partitions < 3 || env.cfg.num_ports < 6) begin
      env.model.error("evict_reserve_burst needs three partitions and six ports");
      env.finish();
    end
    start_up(env);
    for (int p = 0; p < 4; p++) env.set_port_part(p, part_a);
    env.set_port_part(4, part_b);
    env.set_port_part(5, part_b);
    env.set_way_mask(part_a, 8'h0f);
    env.set_way_mask(part_b, 8'hf0);
    env.set_evict(part_b, reserve, 0);
    env.cfg.clean_pull_pct = 0;
    env.cfg.split_pull_pct = 0;

    // Dirty lines in every way of A's sets 8 to 11 and B's sets 12 and 13
    for (int i = 0; i < 64; i++) begin
      eng_op op;
      env.write_bytes(i % 4, line_at(env, i % 4, 8 + (i / 4) % 4, 1600 + i / 16), tb_rand::line(),
                      mask_t'(tb_rand::next()) | 64'h1, 1, op);
    end
    for (int i = 0; i < 32; i++) begin
      eng_op op;
      env.write_bytes(4 + i % 2, line_at(env, i % 4, 12 + (i / 4) % 2, 1610 + i / 8),
                      tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1, op);
    end
    env.wait_quiet();
    env.host.hold_evict_cycles = 100000;

    fork
      while (watching) begin
        int live_a = boundary_live_evictions(env, 8, 4);
        if (live_a > peak_a) peak_a = live_a;
        env.wait_cycles(1);
      end
      begin
        // Misses of A in all four banks, more than the buffer holds
        for (int i = 0; i < 48; i++) begin
          ops.push_back(env.port_agent(i % 4).write_bytes(
                        line_at(
                            env, i % 4, 8 + (i / 4) % 4, 1620 + i / 16
                        ),
                        tb_rand::line(),
                        mask_t'(tb_rand::next()) | 64'h1,
                        1,
                        axi_id_t'(8'h60 + 8'(i % 4))
                        ));
          owners.push_back(i % 4);
        end
        foreach (ops[i]) env.port_agent(owners[i]).push(ops[i]);
        env.wait_cycles(150);

        // One entry freed at a time
        one_start = env.cycle;
        for (int k = 0; k < 24; k++) begin
          boundary_release_eviction(env, 8, 4);
          released++;
          env.wait_cycles(30);
        end

        // B still takes its reserve
        b_start = env.cycle;
        for (int i = 0; i < 4; i++) begin
          eng_op op = env.port_agent(
              4 + i % 2
          ).write_bytes(
              line_at(
                  env, i % 4, 12 + i % 2, 1630
              ),
              tb_rand::line(),
              mask_t'(tb_rand::next()) | 64'h1,
              1,
              8'h68
          );
          env.port_agent(4 + i % 2).push(op);
          ops.push_back(op);
        end
        env.wait_cycles(150);
        watching = 0;
      end
    join

    // Everything released
    env.host.hold_evict_cycles = 0;
    foreach (env.host.arrive_q[i])
      if (env.host.arrive_q[i].t_arrive > env.cycle) env.host.arrive_q[i].t_arrive = env.cycle;
    foreach (ops[i]) env.wait_op(ops[i]);
    foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "write with a dirty victim");

    foreach (env.model.req_history[k]) begin
      pin_req r = env.model.req_history[k];
      int     set = int'((r.req.addr / line_addr_t'(NumBanks)) % line_addr_t'(env.cfg.bank_sets));
      if (r.req.opcode == D2hDirtyEvict && set >= 12 && set < 14 && r.time_sent >= b_start &&
          r.time_sent < b_start + 150)
        b_early++;
      if (r.req.opcode == D2hDirtyEvict && set >= 8 && set < 12 && r.time_sent >= one_start &&
          r.time_sent < b_start)
        refills++;
    end
    $display(
        "evict_reserve_burst: A held at most %0d eviction entries, %0d freed one at a time and %0d taken again, B sent %0d at once",
        peak_a, released, refills, b_early);
    if (refills < released - 2)
      env.model.error($sformatf(
                      "only %0d of %0d freed entries were taken again by A", refills, released));
    if (peak_a > int'(NumEvictEntries) - reserve)
      env.model.error($sformatf(
                      "partition A held %0d eviction entries, more than %0d less B's reserve of %0d",
                      peak_a,
                      NumEvictEntries,
                      reserve
                      ));
    if (peak_a < int'(NumEvictEntries) - reserve)
      env.model.error($sformatf("partition A reached only %0d eviction entries", peak_a));
    if (b_early < reserve)
      env.model.error(
          $sformatf(
          "partition B sent %0d evictions beside A, expected its reserve of %0d", b_early, reserve
          ));
    env.set_evict(part_b, 0, 0);
    env.set_way_mask(part_a, 8'hff);
    env.set_way_mask(part_b, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Selection by name
  // ===========================================================================
  static task automatic run_boundary_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "go_snoop_adjacent":       t_go_snoop_adjacent(env);
      "completion_reserve_slot": t_completion_reserve_slot(env);
      "completion_rready_held":  t_completion_rready_held(env);
      "snoop_evict_pull_adjacent": t_snoop_evict_pull_adjacent(env);
      "evict_reserve_burst":     t_evict_reserve_burst(env);
      default:                   found = 0;
    endcase
  endtask
