// -----------------------------------------------------------------------------
// tests_port_order.svh : same-ID and same-line requests of one port
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int OrderRounds = 4;
  localparam int OrderHoldCycles = 3000;
  localparam int OrderSeenTries = 20;
  localparam int OrderHeldId = 'h6a;
  localparam int OrderLaterId = 'h6b;
  localparam mask_t OrderHeldMask = 64'h00ff_ff00_ff00_0ff0;
  localparam mask_t OrderFetchMask = 64'h0000_0000_0000_00ff;
  localparam int WrapReadGaps[3] = '{30, 200, 600};
  localparam int WrapReadPageLines = 64;
  localparam int WrapReadWriteId = 'h71;
  localparam int WrapReadReadId = 'h72;
  localparam int PairOrderRounds = 4;
  localparam int PairOrderTag = 3800;
  localparam int PairOrderWriteId = 'h73;
  localparam int PairOrderReadId = 'h74;

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  static function automatic line_t line_of_read(eng_op op);
    return {op.rdata[1], op.rdata[0]};
  endfunction

  static function automatic bit bytes_match(line_t seen, line_t want, mask_t mask);
    for (int b = 0; b < LineBytesTb; b++) if (mask[b] && seen[b*8+:8] !== want[b*8+:8]) return 0;
    return 1;
  endfunction

  static task automatic wait_go(tb_env env, line_addr_t line, d2h_req_opcode_e opcode, longint from,
                                output pin_req r);
    longint start = env.cycle;
    r = null;
    while (r == null || !r.go_seen) begin
      env.wait_cycles(1);
      r = last_req(env, line, opcode);
      if (r != null && r.time_sent < from) r = null;
      if (env.cycle - start > 5000) begin
        env.report_outstanding();
        $fatal(1, "[%0d] %s: no GO for a %s of line 0x%0h", env.cycle, env.test_name,
               opcode.name(), line);
      end
    end
  endtask

  // ===========================================================================
  // Write left in a dropped line while its B is held
  // ===========================================================================
  // Port 0 writes line A (write W1) while an older write of the same ID waits
  // on a held RdOwn, so W1 is performed at once but its B comes late. The
  // line is evicted dirty and the DirtyEvict is answered GO-Err, which takes
  // W1's bytes with it. Port 0 then writes the whole line without allocating
  // (W2, another ID, sent as ItoMWr), and port 1 fetches the line again with
  // a partial write before W1's B. The line must read as W2 with port 1's
  // bytes, because the two writes of port 0 were performed in the order they
  // were formed and W1 was lost with the dropped line.
  static task automatic t_port_order(tb_env env);
    int part = part_of(env, 1);
    start_up(env);
    env.set_port_part(port_of(env, 0), part);
    env.set_port_part(port_of(env, 1), part);
    env.set_way_mask(part, 8'h01);

    for (int round = 0; round < OrderRounds; round++) begin
      line_addr_t line      = line_at(env, round, 4 + round, 3400);
      line_addr_t neighbour = line_at(env, round, 4 + round, 3401);
      line_addr_t slow      = line_at(env, (round + 1) % 4, 4 + round, 3402);
      line_t      held_data = tb_rand::line();
      line_t      late_data = tb_rand::line();
      line_t      fetch_data = tb_rand::line();
      line_t      expected;
      line_t      value;
      axi_id_t    held_id  = axi_id_t'(OrderHeldId + 2 * round);
      axi_id_t    later_id = axi_id_t'(OrderLaterId + 2 * round);
      eng_op      first;
      eng_op      held;
      eng_op      later;
      eng_op      op;
      pin_req     evict;
      pin_req     fetch;
      bit         seen = 0;
      longint     seen_at;

      // Line A owned and dirty
      env.write_bytes(1, line, tb_rand::line(), '1, 1, op);
      env.wait_quiet();

      // Older write of the held ID waits on its RdOwn
      env.host.hold_own_cycles = OrderHoldCycles;
      first = env.port_agent(0).write_bytes(slow, tb_rand::line(), 64'h0f0f, 1, held_id);
      env.port_agent(0).push(first);
      wait_request(env, slow, D2hRdOwn, fetch);
      env.host.hold_own_cycles = 0;

      // W1 hits line A, its B behind the older write
      held = env.port_agent(0).write_bytes(line, held_data, OrderHeldMask, 1, held_id);
      env.port_agent(0).push(held);
      for (int k = 0; k < OrderSeenTries && !seen; k++) begin
        env.read_line(1, line, 1, op);
        seen = bytes_match(line_of_read(op), held_data, OrderHeldMask);
      end
      seen_at = env.cycle;
      if (!seen)
        env.model.error($sformatf("round %0d: W1 never read back from line 0x%0h", round, line));
      if (held.done)
        env.model.error($sformatf("round %0d: W1 ended before its line was evicted", round));

      // Dirty eviction answered GO-Err
      env.cfg.go_err_ev_pct = 100;
      op = env.port_agent(1).write_bytes(neighbour, tb_rand::line(), 64'hf0, 1, axi_id_t'(8'h12));
      env.port_agent(1).push(op);
      wait_go(env, line, D2hDirtyEvict, seen_at, evict);
      env.cfg.go_err_ev_pct = 0;
      env.wait_op(op);
      if (evict.go_state != GoErr)
        env.model.error(
            $sformatf(
            "round %0d: DirtyEvict of line 0x%0h answered GO-%s", round, line, evict.go_state.name()
            ));

      // W2 of the same port and line, full line without allocating
      later = env.port_agent(0).write_bytes(line, late_data, '1, 0, later_id);
      env.port_agent(0).push(later);
      env.wait_op(later);
      expect_resp(env, later, AxiRespOkay, "full-line write after the drop");
      if (reqs_on(env, line, evict.time_sent, D2hItoMWr) != 1)
        env.model.error(
            $sformatf(
            "round %0d: W2 sent %0d ItoMWr", round, reqs_on(env, line, evict.time_sent, D2hItoMWr)
            ));

      // Another port fetches the line again before W1's B
      env.write_bytes(1, line, fetch_data, OrderFetchMask, 1, op);
      fetch = last_req(env, line, D2hRdOwn);
      if (fetch == null || fetch.time_sent < later.t_end)
        env.model.error($sformatf("round %0d: no RdOwn of line 0x%0h after W2", round, line));
      if (held.done)
        env.model.error($sformatf("round %0d: W1's B came before the line was fetched again", round
                        ));

      env.wait_op(first);
      env.wait_op(held);
      expect_resp(env, first, AxiRespOkay, "write behind the held RdOwn");
      expect_resp(env, held, AxiRespOkay, "write left in the dropped line");

      // Line reads as W2 with port 1's bytes. This read is judged against the
      // sequence above rather than the reference model, which judges the next.
      expected = late_data;
      for (int b = 0; b < LineBytesTb; b++)
      if (OrderFetchMask[b]) expected[b*8+:8] = fetch_data[b*8+:8];
      op = env.port_agent(1).read_line(line, 1, axi_id_t'(8'h13));
      op.check_off = 1;
      run_op(env, 1, op);
      value = line_of_read(op);
      for (int b = 0; b < LineBytesTb; b++)
      if (value[b*8+:8] !== expected[b*8+:8]) begin
        env.model.error($sformatf(
                        "round %0d: line 0x%0h byte %0d read %02h, expected %02h",
                        round,
                        line,
                        b,
                        value[b*8+:8],
                        expected[b*8+:8]
                        ));
        break;
      end

      // Reference model holds the same read
      env.read_line(0, line, 1, op);
      env.wait_quiet();
    end
    env.set_way_mask(part, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Read of a line whose WRAP write is still taking beats
  // ===========================================================================
  // Port 0 sends a WRAP write of four 32-byte beats from 0x20 of a page's
  // first line, so its first line waits for the wrapped beat, and then reads
  // the whole page. The rest of the write's beats follow only after a gap.
  // The read is formed first and must not wait on the write's first line,
  // whose later W beats need table entries of their own.
  static task automatic t_port_wrap_read(tb_env env);
    int saved_gap = env.cfg.valid_gap_max;
    start_up(env);
    env.cfg.valid_gap_max = 0;

    foreach (WrapReadGaps[round]) begin
      eng_agent   agent = env.port_agent(0);
      line_addr_t page_mask = line_addr_t'(WrapReadPageLines) - line_addr_t'(1);
      line_addr_t base = line_at(env, 0, 0, 3500 + round) & ~page_mask;
      axi_id_t    write_id = axi_id_t'(WrapReadWriteId);
      axi_id_t    read_id = axi_id_t'(WrapReadReadId);
      eng_op      write;
      eng_op      read;
      eng_op      held;
      longint     start;

      // WRAP write, first beat only
      write = agent.make(1, paddr_of(base) + 'h20, 3, 5, AxiBurstWrap, 4'b1111, write_id);
      agent.push(write);
      start = env.cycle;
      while (write.beats_sent == 0) begin
        env.wait_cycles(1);
        if (env.cycle - start > 2000)
          $fatal(
              1, "[%0d] %s: first W beat of %s not taken", env.cycle, env.test_name, write.name()
          );
      end

      // Later beats held by taking the burst off the agent's W queue
      held = agent.w_q.pop_front();

      // Read of the whole page, 64 lines
      read = agent.make(0, paddr_of(base), 127, 5, AxiBurstIncr, 4'b1111, read_id);
      agent.push(read);
      while (read.t_addr == 0) env.wait_cycles(1);
      env.wait_cycles(WrapReadGaps[round]);
      agent.w_q.push_front(held);

      env.wait_op(write, 5000);
      env.wait_op(read, 5000);
      expect_resp(env, write, AxiRespOkay, "WRAP write beside a read of its lines");
      expect_resp(env, read, AxiRespOkay, "read formed while a WRAP write took its beats");
      env.wait_quiet();
    end
    env.cfg.valid_gap_max = saved_gap;
    env.finish();
  endtask

  // ===========================================================================
  // Write and read of one line accepted in one cycle
  // ===========================================================================
  // Port 0 sends an AW and an AR for the same line, accepted in one cycle, and
  // the write's two beats follow. The read's line is formed at its AR and the
  // write's at its last beat, a cycle or more later, so the read must return
  // the host's line without the write, and a later read the write's bytes.
  static task automatic t_port_pair_order(tb_env env);
    int saved_gap = env.cfg.valid_gap_max;
    start_up(env);
    env.cfg.valid_gap_max = 0;

    for (int round = 0; round < PairOrderRounds; round++) begin
      eng_agent   agent = env.port_agent(0);
      line_addr_t line = line_at(env, round % 4, 5, PairOrderTag + round);
      line_t      data = tb_rand::line();
      line_t      prior = env.host.host_value(line);
      int         pairs;
      longint     start;
      eng_op      write;
      eng_op      read;
      eng_op      op;

      env.wait_quiet();
      write = agent.write_bytes(line, data, '1, 1, axi_id_t'(PairOrderWriteId));
      read  = agent.read_line(line, 1, axi_id_t'(PairOrderReadId));
      pairs = agent.pairs;
      agent.push(write);
      agent.push(read);

      start = env.cycle;
      while (read.t_addr == 0 || write.t_addr == 0) begin
        env.wait_cycles(1);
        if (env.cycle - start > 2000)
          $fatal(1, "[%0d] %s: round %0d, AW or AR not accepted", env.cycle, env.test_name, round);
      end
      if (agent.pairs == pairs)
        $fatal(
            1,
            "[%0d] %s: round %0d, AW and AR not accepted in one cycle",
            env.cycle,
            env.test_name,
            round
        );

      env.wait_op(write, 5000);
      env.wait_op(read, 5000);
      expect_resp(env, write, AxiRespOkay, "write accepted beside a read of its line");
      expect_resp(env, read, AxiRespOkay, "read accepted beside a write of its line");
      if (write.t_start <= read.t_addr)
        $fatal(
            1, "[%0d] %s: round %0d, last W beat not after the AR", env.cycle, env.test_name, round
        );
      if (!bytes_match(line_of_read(read), prior, '1))
        env.model.error(
            $sformatf(
            "round %0d: line 0x%0h read in the AW cycle is not the host's line", round, line));

      // Write in place afterwards
      env.read_line(0, line, 1, op);
      if (!bytes_match(line_of_read(op), data, '1))
        env.model.error($sformatf(
                        "round %0d: line 0x%0h misses the write after the pair", round, line));
    end
    env.cfg.valid_gap_max = saved_gap;
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_port_order_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "port_order": t_port_order(env);
      "port_wrap_read": t_port_wrap_read(env);
      "port_pair_order": t_port_pair_order(env);
      default:      found = 0;
    endcase
  endtask
