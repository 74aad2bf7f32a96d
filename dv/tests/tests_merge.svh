// -----------------------------------------------------------------------------
// tests_merge.svh : top-level tests of secondary merges and GO-I re-issue
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Helpers
  // ===========================================================================
  static function automatic int merge_ports(tb_env env, int wanted);
    return (int'(env.cfg.num_ports) < wanted) ? int'(env.cfg.num_ports) : wanted;
  endfunction

  static function automatic line_t read_value(eng_op op);
    if (op.rdata.size() != 2) return 'x;
    return {op.rdata[1], op.rdata[0]};
  endfunction

  // First request of a kind for one line sent at or after a cycle
  static function automatic pin_req first_req(tb_env env, line_addr_t line, longint from,
                                              d2h_req_opcode_e op);
    foreach (env.model.req_history[i])
    if (env.model.req_history[i].req.addr == line && env.model.req_history[i].time_sent >= from &&
          env.model.req_history[i].req.opcode == op)
      return env.model.req_history[i];
    return null;
  endfunction

  static task automatic wait_req(tb_env env, line_addr_t line, longint from, d2h_req_opcode_e op,
                                 int limit = 5000);
    longint start = env.cycle;
    while (first_req(
        env, line, from, op
    ) == null) begin
      env.wait_cycles(1);
      if (env.cycle - start > longint'(limit)) begin
        env.report_outstanding();
        $fatal(1, "[%0d] %s: no %s for line 0x%0h", env.cycle, env.test_name, op.name(), line);
      end
    end
  endtask

  // Disjoint byte masks, each with at least one byte
  static function automatic void split_masks(int owners, ref mask_t masks[$]);
    masks.delete();
    for (int k = 0; k < owners; k++) masks.push_back('0);
    for (int b = 0; b < LineBytesTb; b++) begin
      int k = (b < owners) ? b : int'(tb_rand::below(owners));
      masks[k][b] = 1'b1;
    end
  endfunction

  // Each byte holds one of the writes that cover it, or the prior value
  static function automatic void check_merged_line(tb_env env, string what, line_t seen,
                                                   line_t prior, line_t datas[$], mask_t masks[$]);
    for (int b = 0; b < LineBytesTb; b++) begin
      bit legal = 0;
      bit covered = 0;
      foreach (masks[k]) begin
        if (!masks[k][b]) continue;
        covered = 1;
        if (seen[b*8+:8] === datas[k][b*8+:8]) legal = 1;
      end
      if (!covered) legal = (seen[b*8+:8] === prior[b*8+:8]);
      if (!legal) begin
        env.model.error(
            $sformatf("%s: byte %0d is %02h, not the value of a write to it", what, b, seen[b*8+:8]
            ));
        return;
      end
    end
  endfunction

  // Every tracker must be free again: as many distinct-line misses as there
  // are trackers all reach the host before its first GO, and no request of
  // the partition waits for a tracker credit.
  static task automatic check_trackers_free(tb_env env, line_addr_t base);
    int          trackers = int'(env.cfg.num_trackers);
    int          first = env.model.req_history.size();
    longint      first_go = Never;
    int          before_go = 0;
    longint      full_before;
    longint      full_after;
    bit          saved_fixed = env.cfg.fixed_latency;
    int unsigned saved_lat = env.cfg.fixed_lat;
    eng_op       ops[$];
    env.wait_quiet();
    env.read_counter(0, CountFull, full_before);
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = 800;
    for (int i = 0; i < trackers; i++) begin
      int    port = i % int'(env.cfg.num_ports);
      eng_op op = env.ports[port].read_line(base + line_addr_t'(i), 1, axi_id_t'(port * 16 + 10 + i % 4));
      env.ports[port].push(op);
      ops.push_back(op);
    end
    foreach (ops[i]) env.wait_op(ops[i]);
    env.cfg.fixed_latency = saved_fixed;
    env.cfg.fixed_lat     = saved_lat;
    for (int k = first; k < env.model.req_history.size(); k++)
      if (env.model.req_history[k].time_go >= 0 && env.model.req_history[k].time_go < first_go)
        first_go = env.model.req_history[k].time_go;
    for (int k = first; k < env.model.req_history.size(); k++)
      if (env.model.req_history[k].time_sent < first_go) before_go++;
    env.read_counter(0, CountFull, full_after);
    if (before_go != trackers)
      env.model.error($sformatf(
                      "only %0d of %0d trackers were free after the merges", before_go, trackers));
    if (full_after != full_before)
      env.model.error(
          $sformatf(
          "%0d tracker-full cycles with every tracker expected free", full_after - full_before));
  endtask

  // ===========================================================================
  // Reads of one missing line
  // ===========================================================================
  static task automatic t_merge_reads(tb_env env);
    int ports = int'(env.cfg.num_ports);
    start_up(env);
    env.model.strict_merge = 1;
    env.cfg.lat_min = 120;
    env.cfg.lat_max = 160;
    for (int round = 0; round < 8; round++) begin
      line_addr_t line = line_at(env, round % 4, 40 + round, 1100);
      line_t      prior = env.host.host_value(line);
      longint     from = env.cycle;
      eng_op      ops[$];
      env.cfg.order_mode = round % 3;

      // all ports within a few cycles; on odd rounds port 0 leads
      for (int p = 0; p < ports; p++) begin
        eng_op op = env.ports[p].read_line(line, 1, axi_id_t'(p * 16 + 9));
        env.ports[p].push(op);
        ops.push_back(op);
        if (p == 0 && round % 2 == 1) wait_req(env, line, from, D2hRdShared);
      end
      foreach (ops[i]) env.wait_op(ops[i]);

      foreach (ops[i]) begin
        expect_resp(env, ops[i], AxiRespOkay, "merged read");
        if (read_value(ops[i]) !== prior)
          env.model.error($sformatf("%s: data differs from the host's line", ops[i].name()));
      end
      if (reqs_on(env, line, from, D2hRdShared) != 1 || reqs_any(env, line, from) != 1)
        env.model.error($sformatf(
                        "line 0x%0h: %0d requests for %0d reads of one line",
                        line,
                        reqs_any(
                            env, line, from
                        ),
                        ports
                        ));
    end
    check_trackers_free(env, line_addr_t'(46'h61_0000));
    $display("%s: %0d merges", env.test_name, env.model.merges);
    env.finish();
  endtask

  // Merged reads give their credit back when they merge and are served by
  // the tracker without one, so they complete while the partition's other
  // credits are all held by requests the host answers late
  static task automatic t_merge_credit(tb_env env);
    int part = part_of(env, 1);
    if (env.cfg.num_ports < 4 || env.cfg.num_partitions < 2) begin
      env.model.error("merge_credit needs four ports and two partitions");
      env.finish();
    end
    start_up(env);
    env.model.strict_merge = 1;
    for (int p = 0; p < 4; p++) env.set_port_part(p, part);
    env.set_trackers(part, 0, 5);
    env.cfg.lat_min = 150;
    env.cfg.lat_max = 150;
    env.host.hold_own_cycles = 700;
    for (int round = 0; round < 3; round++) begin
      line_addr_t line = line_at(env, round, 50 + round, 1150);
      longint     from = env.cycle;
      int         owns = count_of(env, D2hRdOwn);
      longint     first_go = Never;
      eng_op      primary;
      eng_op      merged[$];
      eng_op      holders[$];
      env.cfg.order_mode = round % 3;
      primary = env.ports[0].read_line(line, 1, 8'h0b);
      env.ports[0].push(primary);
      wait_req(env, line, from, D2hRdShared);
      for (int p = 1; p < 3; p++) begin
        eng_op op = env.ports[p].read_line(line, 1, axi_id_t'(p * 16 + 11));
        env.ports[p].push(op);
        merged.push_back(op);
      end

      // the partition's other four credits, held by RdOwn the host answers late
      env.wait_cycles(40);
      for (int k = 0; k < 4; k++) begin
        eng_op op = env.ports[3].write_bytes(
            line_at(env, k, 56 + round, 1151), tb_rand::line(), 64'hf0, 1, axi_id_t'(60 + k)
        );
        env.ports[3].push(op);
        holders.push_back(op);
      end
      wait_count(env, D2hRdOwn, owns + 4);
      env.wait_op(primary);
      foreach (merged[i]) env.wait_op(merged[i], 3000);
      foreach (holders[i]) env.wait_op(holders[i], 3000);

      for (int k = 0; k < 4; k++) begin
        pin_req r = first_req(env, line_at(env, k, 56 + round, 1151), from, D2hRdOwn);
        if (r != null && r.time_go >= 0 && r.time_go < first_go) first_go = r.time_go;
      end
      foreach (merged[i]) begin
        expect_resp(env, merged[i], AxiRespOkay, "merged read");
        if (merged[i].t_end >= first_go)
          env.model.error($sformatf(
                          "%s: done at %0d, after its partition's credits came back at %0d",
                          merged[i].name(),
                          merged[i].t_end,
                          first_go
                          ));
      end
      if (reqs_any(env, line, from) != 1)
        env.model.error(
            $sformatf("line 0x%0h: %0d requests for three reads", line, reqs_any(env, line, from)));
    end
    env.host.hold_own_cycles = 0;
    env.set_trackers(part, 0, int'(env.cfg.num_trackers));
    for (int p = 0; p < 4; p++) env.set_port_part(p, 0);
    env.finish();
  endtask

  // ===========================================================================
  // Writes
  // ===========================================================================
  static task automatic t_merge_writes(tb_env env);
    int ports = merge_ports(env, 8);
    start_up(env);
    env.model.strict_merge   = 1;
    env.host.hold_own_cycles = 120;
    for (int round = 0; round < 8; round++) begin
      line_addr_t line = line_at(env, round % 4, 20 + round, 1120);
      line_t      prior = env.host.host_value(line);
      longint     from = env.cycle;
      bit         full = (round % 4 == 3);
      d2h_req_opcode_e own = full ? D2hRdOwnNoData : D2hRdOwn;
      mask_t      masks[$];
      line_t      datas[$];
      eng_op      ops[$];
      eng_op      op;
      host_txn    t;
      env.cfg.order_mode = round % 3;
      split_masks(ports, masks);
      if (full) masks[0] = '1;
      for (int k = 0; k < ports; k++) datas.push_back(tb_rand::line());

      // primary first, then the other ports while its request is out
      op = env.ports[0].write_bytes(line, datas[0], masks[0], 1, 8'h0c);
      env.ports[0].push(op);
      ops.push_back(op);
      wait_req(env, line, from, own);
      for (int p = 1; p < ports; p++) begin
        op = env.ports[p].write_bytes(line, datas[p], masks[p], 1, axi_id_t'(p * 16 + 12));
        env.ports[p].push(op);
        ops.push_back(op);
      end
      foreach (ops[i]) env.wait_op(ops[i]);
      foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "merged write");
      if (reqs_on(env, line, from, own) != 1 || reqs_any(env, line, from) != 1)
        env.model.error($sformatf(
                        "line 0x%0h: %0d requests for %0d writes to one line",
                        line,
                        reqs_any(
                            env, line, from
                        ),
                        ports
                        ));

      // every byte in the cache, then in host memory after a SnpInv
      env.read_line(round % ports, line, 1, op);
      check_merged_line(env, $sformatf("read of line 0x%0h", line), read_value(op), prior, datas,
                        masks);
      t = env.host.snoop(line, SnpInv);
      expect_snoop(env, t, MesiM, MesiI, 1, "SnpInv after merged writes");
      check_merged_line(env, $sformatf("host memory of line 0x%0h", line), env.host.get_line(line
                        ).mem, prior, datas, masks);
    end
    env.host.hold_own_cycles = 0;
    check_trackers_free(env, line_addr_t'(46'h62_0000));
    $display("%s: %0d merges", env.test_name, env.model.merges);
    env.finish();
  endtask

  // A read merged into RdOwnNoData must not see the way before the write
  // fills it. A one-way partition makes that way hold another line's data,
  // and its readers share the partition so that they merge.
  static task automatic t_merge_nodata_read(tb_env env);
    int narrow = part_of(env, 1);
    int readers = merge_ports(env, 8) - 1;
    if (readers < 1) begin
      env.model.error("merge_nodata_read needs two ports");
      env.finish();
    end
    start_up(env);
    env.model.strict_merge = 1;
    for (int p = 0; p <= readers; p++) env.set_port_part(p, narrow);
    env.set_way_mask(narrow, 8'h01);
    for (int round = 0; round < 12; round++) begin
      int         bank = round % 4;
      line_addr_t line = line_at(env, bank, 24 + round, 1130);
      line_addr_t other = line_at(env, bank, 24 + round, 1131);
      line_t      prior = env.host.host_value(line);
      line_t      data = tb_rand::line();
      longint     from;
      eng_op      write_op;
      eng_op      read_op;
      eng_op      op;

      // the only way of the set holds another line
      env.read_line(0, other, 1, op);
      env.host.hold_own_cycles = 40 + 30 * (round % 3);
      from = env.cycle;
      write_op = env.ports[0].write_bytes(line, data, '1, 1, 8'h0d);
      env.ports[0].push(write_op);
      wait_req(env, line, from, D2hRdOwnNoData);
      env.wait_cycles(round % 4);
      read_op = env.ports[1+round%readers].read_line(line, 1, axi_id_t'(8'h1d));
      env.ports[1+round%readers].push(read_op);
      env.wait_op(write_op);
      env.wait_op(read_op);
      expect_resp(env, write_op, AxiRespOkay, "full-line write");
      expect_resp(env, read_op, AxiRespOkay, "read merged into RdOwnNoData");

      // the written line, or the host's line if the read was ordered first
      if (read_value(read_op) !== data && read_value(read_op) !== prior)
        env.model.error($sformatf(
                        "%s: neither the written line nor the host's line: %s",
                        read_op.name(),
                        hex_line(
                            read_value(read_op)
                        )
                        ));
      if (reqs_any(env, line, from) != 1)
        env.model.error($sformatf(
                        "line 0x%0h: %0d requests for a write and a merged read",
                        line,
                        reqs_any(
                            env, line, from
                        )
                        ));
      env.read_line(2, line, 1, op);
    end
    env.host.hold_own_cycles = 0;
    env.set_way_mask(narrow, 8'hff);
    for (int p = 0; p <= readers; p++) env.set_port_part(p, 0);
    check_trackers_free(env, line_addr_t'(46'h63_0000));
    env.finish();
  endtask

  // A write to a line whose RdShared is out waits for the release, then
  // upgrades with a request of its own
  static task automatic t_merge_park_rdshared(tb_env env);
    start_up(env);
    env.model.strict_merge = 1;
    env.cfg.lat_min = 120;
    env.cfg.lat_max = 160;
    for (int round = 0; round < 9; round++) begin
      line_addr_t line = line_at(env, round % 4, 30 + round, 1140);
      longint     from = env.cycle;
      int         kind = round % 3;   // 0 partial write, 1 full-line write, 2 atomic
      d2h_req_opcode_e own = (kind == 1) ? D2hRdOwnNoData : D2hRdOwn;
      eng_op      read_op;
      eng_op      write_op;
      eng_op      op;
      pin_req     shared;
      pin_req     upgrade;
      env.cfg.order_mode = round % 3;
      read_op = env.ports[0].read_line(line, 1, 8'h0e);
      env.ports[0].push(read_op);
      wait_req(env, line, from, D2hRdShared);
      case (kind)
        0: write_op = env.port_agent(1).write_bytes(line, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1,
                                                    8'h1e);
        1: write_op = env.port_agent(1).write_bytes(line, tb_rand::line(), '1, 1, 8'h1e);
        default: write_op = env.port_agent(1).atomic(paddr_of(line) + 16, 6'b100000, 3, 128'(tb_rand::next()), '0,
                                                     8'h9e);
      endcase
      env.port_agent(1).push(write_op);
      env.wait_op(read_op);
      env.wait_op(write_op);
      expect_resp(env, read_op, AxiRespOkay, "primary read");
      expect_resp(env, write_op, AxiRespOkay, "write behind a RdShared");

      shared  = first_req(env, line, from, D2hRdShared);
      upgrade = first_req(env, line, from, own);
      if (reqs_on(
              env, line, from, D2hRdShared
          ) != 1 || reqs_on(
              env, line, from, own
          ) != 1 || reqs_any(
              env, line, from
          ) != 2) begin
        env.model.error($sformatf(
                        "line 0x%0h: %0d RdShared, %0d %s of %0d requests, expected one each",
                        line,
                        reqs_on(
                            env, line, from, D2hRdShared
                        ),
                        reqs_on(
                            env, line, from, own
                        ),
                        own.name(),
                        reqs_any(
                            env, line, from
                        )
                        ));
      end else begin
        if (upgrade.time_sent <= shared.time_done)
          env.model.error($sformatf(
                          "line 0x%0h: %s at %0d before the RdShared completed at %0d",
                          line,
                          own.name(),
                          upgrade.time_sent,
                          shared.time_done
                          ));
        if (!upgrade.was_upgrade)
          env.model.error($sformatf("line 0x%0h: %s was not an upgrade from S", line, own.name()));
      end
      env.read_line(2, line, 1, op);
    end
    env.finish();
  endtask

  // ===========================================================================
  // Snoop after the GO of a merged RdOwn
  // ===========================================================================
  // The snoop reaches the tracker before its fill, so only the primary is
  // performed ahead of it, and the merged writes go back to their ports.
  static task automatic t_merge_snoop(tb_env env);
    int ports = merge_ports(env, 4);
    if (ports < 2) begin
      env.model.error("merge_snoop needs two ports");
      env.finish();
    end
    start_up(env);
    env.model.strict_merge   = 1;
    env.host.hold_own_cycles = 100;
    for (int round = 0; round < 6; round++) begin
      line_addr_t line = line_at(env, round % 4, 36 + round, 1160);
      line_t      prior = env.host.host_value(line);
      longint     from = env.cycle;
      mask_t      masks[$];
      line_t      datas[$];
      eng_op      ops[$];
      eng_op      op;
      host_txn    t;
      host_txn    last;
      line_t      fwd;
      env.cfg.order_mode = 1 + round % 2;
      split_masks(ports, masks);
      for (int k = 0; k < ports; k++) datas.push_back(~prior ^ (line_t'(k) << (8 * k)));
      env.host.snoop_after_go        = 1;
      env.host.snoop_after_go_op     = SnpInv;
      env.host.snoop_after_go_states = 5'b00100;
      env.host.snoop_after_go_txn    = null;

      op = env.ports[0].write_bytes(line, datas[0], masks[0], 1, 8'h0f);
      env.ports[0].push(op);
      ops.push_back(op);
      wait_req(env, line, from, D2hRdOwn);
      for (int p = 1; p < ports; p++) begin
        op = env.ports[p].write_bytes(line, datas[p], masks[p], 1, axi_id_t'(p * 16 + 15));
        env.ports[p].push(op);
        ops.push_back(op);
      end
      foreach (ops[i]) env.wait_op(ops[i]);
      foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "write of a group met by a snoop");

      t = env.host.snoop_after_go_txn;
      if (t == null) begin
        env.model.error($sformatf("line 0x%0h: no snoop followed the GO-E", line));
        continue;
      end
      expect_snoop(env, t, MesiM, MesiI, 1, "SnpInv after the GO-E of a merged RdOwn");
      fwd = t.data.data;
      for (int b = 0; b < LineBytesTb; b++) begin
        logic [7:0] expect_byte = masks[0][b] ? datas[0][b*8+:8] : prior[b*8+:8];
        if (fwd[b*8+:8] !== expect_byte) begin
          env.model.error($sformatf(
                          "line 0x%0h byte %0d: forwarded %02h, expected %02h (%s)",
                          line,
                          b,
                          fwd[b*8+:8],
                          expect_byte,
                          masks[0][b] ? "primary write" : "merged write not yet performed"
                          ));
          break;
        end
      end
      if (reqs_on(env, line, t.t_snoop, D2hRdOwn) == 0)
        env.model.error($sformatf(
                        "line 0x%0h: the merged writes sent no new RdOwn after the snoop", line));

      // host memory ends with every write
      last = env.host.snoop(line, SnpInv);
      env.wait_txn(last);
      check_merged_line(env, $sformatf("host memory of line 0x%0h", line), env.host.get_line(line
                        ).mem, prior, datas, masks);
    end
    env.host.snoop_after_go  = 0;
    env.host.hold_own_cycles = 0;
    check_trackers_free(env, line_addr_t'(46'h64_0000));
    env.finish();
  endtask

  // ===========================================================================
  // GO-I and GO-Err on a merged read
  // ===========================================================================
  static task automatic t_merge_go_read(tb_env env, go_state_e go);
    int ports = merge_ports(env, 4);
    start_up(env);
    env.model.strict_merge = 1;
    env.cfg.lat_min = 120;
    env.cfg.lat_max = 160;
    for (int round = 0; round < 6; round++) begin
      line_addr_t line = line_at(env, round % 4, 44 + round, go == GoI ? 1170 : 1171);
      line_t      prior = env.host.host_value(line);
      longint     from = env.cycle;
      eng_op      primary;
      eng_op      merged[$];
      env.cfg.order_mode       = round % 3;
      env.host.forced_go_valid = 1;
      env.host.forced_go       = go;
      primary = env.ports[0].read_line(line, 1, 8'h07);
      env.ports[0].push(primary);
      wait_req(env, line, from, D2hRdShared);
      for (int p = 1; p < ports; p++) begin
        eng_op op = env.ports[p].read_line(line, 1, axi_id_t'(p * 16 + 7));
        env.ports[p].push(op);
        merged.push_back(op);
      end
      env.wait_op(primary);
      foreach (merged[i]) env.wait_op(merged[i]);

      // the primary alone takes the GO-I or GO-Err line
      if (go == GoErr) begin
        expect_resp(env, primary, AxiRespSlvErr, "primary read with GO-Err");
      end else begin
        expect_resp(env, primary, AxiRespOkay, "primary read with GO-I");
        if (read_value(primary) !== prior)
          env.model.error($sformatf("%s: data differs from the host's line", primary.name()));
      end
      foreach (merged[i]) begin
        expect_resp(env, merged[i], AxiRespOkay, $sformatf("read merged into a GO-%s", go.name()));
        if (read_value(merged[i]) !== prior)
          env.model.error($sformatf("%s: data differs from the host's line", merged[i].name()));
      end

      // the merged reads go back to their ports and send one new RdShared
      if (ports > 1 && (reqs_on(
              env, line, from, D2hRdShared
          ) != 2 || reqs_any(
              env, line, from
          ) != 2))
        env.model.error($sformatf(
                        "line 0x%0h: %0d requests after GO-%s with merged reads, expected 2",
                        line,
                        reqs_any(
                            env, line, from
                        ),
                        go.name()
                        ));
      if (env.host.forced_go_valid) env.model.error("the forced GO was never used");
    end
    check_trackers_free(env, line_addr_t'(46'h65_0000) + (go == GoI ? 0 : 46'h1000));
    env.finish();
  endtask

  // ===========================================================================
  // GO-I on RdOwn with a write
  // ===========================================================================
  // The tracker writes the line through to the host with WrInv for a partial
  // write and ItoMWr for a full line, under its own cqid.
  static task automatic t_go_i_rdown_write(tb_env env);
    start_up(env);
    env.host.hold_own_cycles = 80;
    for (int round = 0; round < 9; round++) begin
      line_addr_t line = line_at(env, round % 4, 52 + round, 1180);
      int         kind = round % 3;   // 0 partial, 1 full line, 2 partial with a merged full line
      line_t      data = tb_rand::line();
      line_t      full_data = tb_rand::line();
      mask_t      mask = (kind == 1) ? '1 : (mask_t'(tb_rand::next()) & 64'h0fff_ffff_ffff_fff0) | 64'h10;
      longint     from = env.cycle;
      d2h_req_opcode_e own = (kind == 1) ? D2hRdOwnNoData : D2hRdOwn;
      d2h_req_opcode_e write_through = (kind == 1) ? D2hItoMWr : D2hWrInv;
      eng_op      ops[$];
      eng_op      op;
      pin_req     first;
      pin_req     again;
      host_txn    t;
      line_t      memory;
      env.cfg.order_mode       = round % 3;
      env.host.forced_go_valid = 1;
      env.host.forced_go       = GoI;
      op = env.ports[0].write_bytes(line, data, mask, 1, 8'h06);
      env.ports[0].push(op);
      ops.push_back(op);
      if (kind == 2) begin
        wait_req(env, line, from, own);
        op = env.port_agent(1).write_bytes(line, full_data, '1, 1, 8'h16);
        env.port_agent(1).push(op);
        ops.push_back(op);
      end
      foreach (ops[i]) env.wait_op(ops[i]);
      foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "write after GO-I on its RdOwn");

      first = first_req(env, line, from, own);
      again = (first == null) ? null : first_req(env, line, first.time_sent + 1, write_through);
      if (first == null || again == null) begin
        env.model.error(
            $sformatf("line 0x%0h: no %s followed by %s", line, own.name(), write_through.name()));
      end else begin
        if (first.go_state != GoI)
          env.model.error($sformatf(
                          "line 0x%0h: %s answered GO-%s, GO-I expected",
                          line,
                          own.name(),
                          first.go_state.name()
                          ));
        if (again.req.cqid != first.req.cqid)
          env.model.error($sformatf(
                          "line 0x%0h: %s cqid 0x%0h, the %s had 0x%0h",
                          line,
                          write_through.name(),
                          again.req.cqid,
                          own.name(),
                          first.req.cqid
                          ));
        if (!again.pull_data_seen)
          env.model.error($sformatf("line 0x%0h: %s without pull data", line, write_through.name()
                          ));
        else if (again.pull_byte_en != mask)
          env.model.error($sformatf(
                          "line 0x%0h: %s byte enables %h, expected %h",
                          line,
                          write_through.name(),
                          again.pull_byte_en,
                          mask
                          ));
      end
      if (kind != 2 && reqs_any(env, line, from) != 2)
        env.model.error($sformatf(
                        "line 0x%0h: %0d requests, expected %s and %s",
                        line,
                        reqs_any(
                            env, line, from
                        ),
                        own.name(),
                        write_through.name()
                        ));

      // host memory holds the write; a host CPU read takes any cached copy
      t = env.host.cpu_op(TxnCpuRead, line, '0, '0);
      env.wait_txn(t);
      memory = env.host.host_value(line);
      for (int b = 0; b < LineBytesTb; b++) begin
        bit ok;
        if (kind == 2)
          ok = (memory[b*8+:8] === full_data[b*8+:8]) || (mask[b] && memory[b*8+:8] === data[b*8+:8]);
        else ok = !mask[b] || memory[b*8+:8] === data[b*8+:8];
        if (!ok) begin
          env.model.error(
              $sformatf(
              "line 0x%0h byte %0d: host memory holds %02h after the write", line, b, memory[b*8+:8]
              ));
          break;
        end
      end
      env.read_line(2, line, 1, op);
    end
    env.host.hold_own_cycles = 0;
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_merge_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "merge_reads":         t_merge_reads(env);
      "merge_credit":        t_merge_credit(env);
      "merge_writes":        t_merge_writes(env);
      "merge_nodata_read":   t_merge_nodata_read(env);
      "merge_park_rdshared": t_merge_park_rdshared(env);
      "merge_snoop":         t_merge_snoop(env);
      "merge_go_i":          t_merge_go_read(env, GoI);
      "merge_go_err":        t_merge_go_read(env, GoErr);
      "go_i_rdown_write":    t_go_i_rdown_write(env);
      default:               found = 0;
    endcase
  endtask
