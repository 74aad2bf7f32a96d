// -----------------------------------------------------------------------------
// tests_pick.svh : lookup pick under write streams, partitions without ways
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int PickSnoopBound = 40;
  localparam int PickStreamLines = 8;
  localparam int PickStreamTag = 2400;
  localparam int PickSnoops = 12;
  localparam int PickSnoopWait = 2000;
  localparam real PickStreamRate = 0.5;
  localparam int PickFlushes = 6;
  localparam int PickFlushWatchdog = 5000;
  localparam int PickAtomicWait = 2000;
  localparam int PickTargets = 20;
  localparam int PickTargetSet = 40;
  localparam int PickTargetOpen = 2;

  // ===========================================================================
  // Partial-write streams in both way groups of bank 0
  // ===========================================================================
  // The lower half of the ports is partition 0 in way group 0 and the upper
  // half partition 1 in way group 1. Each port writes parts of its own lines,
  // which are made M first, so every write is a read-modify-write hit. The
  // two groups' writes can then alternate so that one group's data port is
  // always reserved at P+3.
  static bit pick_streaming;

  static function automatic line_addr_t stream_line(tb_env env, int port, int index);
    int half = int'(env.cfg.num_ports) / 2;
    return line_at(env, 0, PickStreamLines * (port % half) + index, PickStreamTag + port / half);
  endfunction

  static task automatic stream_setup(tb_env env);
    int half = int'(env.cfg.num_ports) / 2;
    foreach (env.ports[p]) env.set_port_part(p, p < half ? 0 : 1);
    env.set_way_mask(0, 8'h0f);
    env.set_way_mask(1, 8'hf0);
    foreach (env.ports[p])
      for (int k = 0; k < PickStreamLines; k++) begin
        eng_op op;
        env.write_bytes(p, stream_line(env, p, k), tb_rand::line(), '1, 1, op);
      end
  endtask

  // Each port keeps its write queue full and takes its lines in turn, so no
  // port waits on its own previous write to a line.
  static task automatic stream_start(tb_env env);
    pick_streaming = 1;
    fork
      begin
        int next[MaxPorts];
        while (pick_streaming) begin
          foreach (env.ports[p])
          if (env.ports[p].writes_open() < int'(env.cfg.max_writes)) begin
            mask_t mask = mask_t'(tb_rand::next()) & 64'h0000_ffff_0000_ffff;
            if (mask == '0) mask = 64'h1;
            env.ports[p].push(env.ports[p].write_bytes(
                              stream_line(
                                  env, p, next[p]
                              ),
                              tb_rand::line(),
                              mask,
                              1,
                              axi_id_t'(p * 16 + next[p] % 4)
                              ));
            next[p] = (next[p] + 1) % PickStreamLines;
          end
          env.wait_cycles(1);
        end
      end
    join_none
  endtask

  static task automatic stream_stop(tb_env env);
    pick_streaming = 0;
    env.wait_cycles(2);
  endtask

  static function automatic longint writes_completed(tb_env env);
    longint total = 0;
    foreach (env.ports[p]) total += env.ports[p].writes_done;
    return total;
  endfunction

  static function automatic bit stream_ports(tb_env env, string test);
    if (env.cfg.num_ports >= 4 && env.cfg.num_partitions >= 2) return 1;
    env.model.error($sformatf(
                    "%s needs 4 ports and 2 partitions, built with %0d and %0d",
                    test,
                    env.cfg.num_ports,
                    env.cfg.num_partitions
                    ));
    return 0;
  endfunction

  // ===========================================================================
  // Snoop answer beside the streams
  // ===========================================================================
  // Snoops go one at a time to other lines of bank 0, half of them held M and
  // half not cached, so no snoop meets the interlock or a tracker. A snoop
  // still unanswered after PickSnoopWait cycles stops the streams, so the
  // test ends with the answer it then gets.
  static task automatic t_starve_snoop_partial(tb_env env);
    h2d_snp_opcode_e ops[3] = '{SnpData, SnpInv, SnpCur};
    int              half = int'(env.cfg.num_ports) / 2;
    longint          writes_before;
    longint          writes_after;
    longint          window_start;
    longint          window_end;
    real             rate;
    int              answered = 0;
    if (!stream_ports(env, "starve_snoop_partial")) env.finish(0, "build too small");
    env.cfg.d2h_init_credits = 64;
    env.cfg.valid_gap_max    = 0;
    env.cfg.ready_pct        = 100;
    env.cfg.max_writes       = 16;
    env.cfg.lat_min          = 20;
    env.cfg.lat_max          = 60;
    start_up(env);
    stream_setup(env);

    // snoop targets
    for (int i = 0; i < PickSnoops; i += 2) begin
      eng_op op;
      env.write_bytes(i % 4 == 0 ? 0 : half, line_at(env, 0, 40 + i, PickStreamTag),
                      tb_rand::line(), '1, 1, op);
    end

    stream_start(env);
    env.wait_cycles(500);
    writes_before = writes_completed(env);
    window_start  = env.cycle;
    for (int i = 0; i < PickSnoops && pick_streaming; i++) begin
      line_addr_t line = line_at(env, 0, 40 + i, PickStreamTag);
      host_txn    t = env.host.snoop(line, ops[i%3]);
      longint     start = env.cycle;
      while (!t.got_rsp && env.cycle - start < longint'(PickSnoopWait)) env.wait_cycles(1);
      if (!t.got_rsp) begin
        $display("[%0d] %s: %s to line 0x%0h sent at %0d unanswered, writes stopped", env.cycle,
                 env.test_name, ops[i%3].name(), line, t.t_snoop);
        window_end   = env.cycle;
        writes_after = writes_completed(env);
        stream_stop(env);
        env.wait_txn(t);
        $display("[%0d] %s: snoop answered at %0d", env.cycle, env.test_name, t.t_rsp);
      end
      $display("[%0d] %s: %s to line 0x%0h answered in %0d cycles", env.cycle, env.test_name,
               ops[i%3].name(), line, t.t_rsp - t.t_snoop);
      answered++;
      if (pick_streaming) env.wait_cycles(int'(tb_rand::range(40, 160)));
    end
    if (pick_streaming) begin
      window_end   = env.cycle;
      writes_after = writes_completed(env);
      stream_stop(env);
    end
    env.wait_quiet();

    rate = real'(writes_after - writes_before) / real'(window_end - window_start);
    $display("STARVE SNOOP: %0d snoops, worst answer %0d cycles, %0.3f partial writes per cycle",
             answered, env.model.max_snoop_latency(), rate);
    if (rate < PickStreamRate)
      env.model.error($sformatf("only %0.3f partial writes per cycle beside the snoops", rate));
    env.measure("starve_snoop_partial", real'(env.model.max_snoop_latency()));
    env.finish(env.model.max_snoop_latency() <= longint'(PickSnoopBound), $sformatf(
               "a snoop took %0d cycles beside the partial writes", env.model.max_snoop_latency()));
  endtask

  // ===========================================================================
  // Snoop of a line written beside the streams
  // ===========================================================================
  // Port 0 leaves its stream and writes parts of one held line after another,
  // each write waiting on the interlock of the one before. A snoop of that
  // line sent at a random time can reach the bank while a write is in flight
  // and become clear of the interlock some cycles later, when the streams of
  // both way groups have kept the data ports reserved all along. The snoop
  // must then hold the partial writes back and take its lookup.
  static bit         pick_target_on;
  static line_addr_t pick_target;

  static task automatic target_stream_start(tb_env env);
    pick_streaming = 1;
    fork
      begin
        int next[MaxPorts];
        while (pick_streaming) begin
          foreach (env.ports[p]) begin
            mask_t mask = mask_t'(tb_rand::next()) & 64'h0000_ffff_0000_ffff;
            if (mask == '0) mask = 64'h1;
            if (p == 0) begin
              if (pick_target_on && env.ports[p].writes_open() < PickTargetOpen)
                env.ports[p].push(env.ports[p].write_bytes(
                                  pick_target, tb_rand::line(), mask, 1, axi_id_t'(next[p] % 4)));
              next[p]++;
            end else if (env.ports[p].writes_open() < int'(env.cfg.max_writes)) begin
              env.ports[p].push(env.ports[p].write_bytes(
                                stream_line(
                                    env, p, next[p]
                                ),
                                tb_rand::line(),
                                mask,
                                1,
                                axi_id_t'(p * 16 + next[p] % 4)
                                ));
              next[p] = (next[p] + 1) % PickStreamLines;
            end
          end
          env.wait_cycles(1);
        end
      end
    join_none
  endtask

  static task automatic t_starve_snoop_written(tb_env env);
    h2d_snp_opcode_e ops[3] = '{SnpInv, SnpData, SnpCur};
    int              answered = 0;
    if (!stream_ports(env, "starve_snoop_written")) env.finish(0, "build too small");
    env.cfg.d2h_init_credits = 64;
    env.cfg.valid_gap_max    = 0;
    env.cfg.ready_pct        = 100;
    env.cfg.max_writes       = 16;
    env.cfg.lat_min          = 20;
    env.cfg.lat_max          = 60;
    start_up(env);
    stream_setup(env);

    // snoop targets, held M in partition 0
    for (int i = 0; i < PickTargets; i++) begin
      eng_op op;
      env.write_bytes(0, line_at(env, 0, PickTargetSet + i, PickStreamTag), tb_rand::line(), '1, 1,
                      op);
    end

    target_stream_start(env);
    env.wait_cycles(200);
    for (int i = 0; i < PickTargets && pick_streaming; i++) begin
      host_txn t;
      longint  start;
      pick_target    = line_at(env, 0, PickTargetSet + i, PickStreamTag);
      pick_target_on = 1;
      env.wait_cycles(int'(tb_rand::range(20, 60)));
      t     = env.host.snoop(pick_target, ops[i%3]);
      start = env.cycle;
      while (!t.got_rsp && env.cycle - start < longint'(PickSnoopWait)) env.wait_cycles(1);
      if (!t.got_rsp) begin
        $display("[%0d] %s: %s to line 0x%0h sent at %0d unanswered, writes stopped", env.cycle,
                 env.test_name, ops[i%3].name(), pick_target, t.t_snoop);
        stream_stop(env);
        env.wait_txn(t);
      end
      $display("[%0d] %s: %s to line 0x%0h answered in %0d cycles", env.cycle, env.test_name,
               ops[i%3].name(), pick_target, t.t_rsp - t.t_snoop);
      answered++;

      // the next line once port 0 has no write of this one left
      pick_target_on = 0;
      while (env.ports[0].writes_open() > 0) env.wait_cycles(1);
    end
    if (pick_streaming) stream_stop(env);
    env.wait_quiet();

    $display("STARVE SNOOP WRITTEN: %0d snoops, worst answer %0d cycles", answered,
             env.model.max_snoop_latency());
    env.measure("starve_snoop_written", real'(env.model.max_snoop_latency()));
    env.finish(env.model.max_snoop_latency() <= longint'(PickSnoopBound), $sformatf(
               "a snoop took %0d cycles beside the partial writes", env.model.max_snoop_latency()));
  endtask

  // ===========================================================================
  // Flush by address beside the streams
  // ===========================================================================
  // Lines of bank 0 outside the streamed sets are flushed one at a time, held
  // M, S or not cached. No end of a flush by address is stated, so progress
  // is judged by a watchdog far above the host round trips a flush needs. A
  // flush still busy at the watchdog stops the streams and is then waited out,
  // and the flushes after it run without them.
  static task automatic t_starve_flush_partial(tb_env env);
    line_addr_t  lines[$];
    mesi_e       states[$];
    longint      writes_before;
    longint      window_start;
    longint      window_end;
    longint      worst = 0;
    real         rate;
    int          starved = 0;
    if (!stream_ports(env, "starve_flush_partial")) env.finish(0, "build too small");
    env.cfg.d2h_init_credits = 64;
    env.cfg.valid_gap_max    = 0;
    env.cfg.ready_pct        = 100;
    env.cfg.max_writes       = 16;
    env.cfg.lat_min          = 20;
    env.cfg.lat_max          = 60;
    start_up(env);
    stream_setup(env);

    // flush targets
    for (int i = 0; i < PickFlushes; i++) begin
      line_addr_t line = line_at(env, 0, 40 + i, PickStreamTag + 4);
      int         port = i % 2 == 0 ? 0 : int'(env.cfg.num_ports) / 2;
      eng_op      op;
      case (i % 3)
        0: begin
          env.write_bytes(port, line, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1, op);
          states.push_back(MesiM);
        end
        1: begin
          env.read_line(port, line, 1, op);
          states.push_back(MesiS);
        end
        default: states.push_back(MesiI);
      endcase
      lines.push_back(line);
    end

    stream_start(env);
    env.wait_cycles(500);
    writes_before = writes_completed(env);
    window_start  = env.cycle;
    window_end    = -1;
    foreach (lines[i]) begin
      logic [31:0] status;
      longint      start = env.cycle;
      longint      last_busy;
      longint      done_at;
      string       what = $sformatf("flush of line 0x%0h held %s", lines[i], mesi_name(states[i]));
      env.start_flush(FlushAddr, 0, lines[i]);
      do begin
        env.csr_read(12'h03c, status);
        if (status[0] && env.cycle - start > longint'(PickFlushWatchdog)) begin
          $display("[%0d] %s: %s still busy past the watchdog, writes stopped", env.cycle,
                   env.test_name, what);
          window_end = env.cycle;
          rate = real'(writes_completed(env) - writes_before) / real'(window_end - window_start);
          stream_stop(env);
          starved++;
          break;
        end
      end while (status[0] && pick_streaming);
      env.wait_flush(last_busy, done_at);
      $display("[%0d] %s: %s done in %0d cycles", env.cycle, env.test_name, what, done_at - start);
      if (done_at - start > worst) worst = done_at - start;

      // eviction by state, then one CLFlush
      if (reqs_on(
              env, lines[i], start, D2hDirtyEvict
          ) != (states[i] == MesiM ? 1 : 0) || reqs_on(
              env, lines[i], start, D2hClFlush
          ) != 1)
        env.model.error($sformatf(
                        "%s: %0d DirtyEvict and %0d CLFlush",
                        what,
                        reqs_on(
                            env, lines[i], start, D2hDirtyEvict
                        ),
                        reqs_on(
                            env, lines[i], start, D2hClFlush
                        )
                        ));
      env.wait_cycles(int'(tb_rand::range(40, 160)));
    end
    if (pick_streaming) begin
      window_end = env.cycle;
      rate = real'(writes_completed(env) - writes_before) / real'(window_end - window_start);
      stream_stop(env);
    end
    env.wait_quiet();

    // flushed lines miss
    foreach (lines[i]) begin
      eng_op  op;
      longint from = env.cycle;
      env.read_line(1, lines[i], 1, op);
      if (reqs_any(env, lines[i], from) == 0)
        env.model.error($sformatf("line 0x%0h still cached after its flush", lines[i]));
    end

    $display("STARVE FLUSH: %0d flushes, worst %0d cycles, %0.3f partial writes per cycle",
             lines.size(), worst, rate);
    if (rate < PickStreamRate)
      env.model.error($sformatf("only %0.3f partial writes per cycle beside the flushes", rate));
    env.measure("starve_flush_partial", real'(worst));
    env.finish(starved == 0, $sformatf(
               "a flush by address was busy for over %0d cycles beside the partial writes",
               PickFlushWatchdog
               ));
  endtask

  // ===========================================================================
  // Accesses of a partition with way mask zero
  // ===========================================================================
  // Port 2 is placed in a partition with no ways, so all its accesses are
  // non-allocating although it sends them with the allocate hints. Port 1 is
  // in partition 0 with every way and provides the lines port 2 hits. The
  // model's no-allocate window is opened, because the model otherwise takes
  // an RdCurr for a read sent with the allocate hints as an error. A build
  // with fewer than four partitions takes its last one, as partition 3 folded
  // onto three partitions would be partition 0 itself.
  static function automatic int no_ways_part(tb_env env);
    return int'(env.cfg.num_partitions) > 3 ? 3 : int'(env.cfg.num_partitions) - 1;
  endfunction

  static task automatic no_ways_setup(tb_env env, string test);
    if (env.cfg.num_ports < 3 || env.cfg.num_partitions < 2) begin
      env.model.error($sformatf("%s needs 3 ports and 2 partitions", test));
      env.finish(0, "build too small");
    end
    env.cfg.lat_min = 20;
    env.cfg.lat_max = 60;
    start_up(env);
    env.set_port_part(1, 0);
    env.set_port_part(2, no_ways_part(env));
    env.set_way_mask(no_ways_part(env), 8'h00);
    env.model.noalloc_window = 1;
  endtask

  // A later read of port 2 still goes to the host
  static task automatic expect_not_cached(tb_env env, line_addr_t line, string why);
    eng_op  op;
    longint from = env.cycle;
    env.read_line(2, line, 1, op);
    expect_resp(env, op, AxiRespOkay, why);
    if (reqs_any(env, line, from) == 0)
      env.model.error($sformatf("%s: line 0x%0h was cached", why, line));
  endtask

  static task automatic expect_only(tb_env env, line_addr_t line, longint from,
                                    d2h_req_opcode_e opcode, string why);
    int total = reqs_any(env, line, from);
    int match = reqs_on(env, line, from, opcode);
    if (total != 1 || match != 1)
      env.model.error($sformatf(
                      "%s: line 0x%0h sent %0d requests, %0d of them %s, expected one %s",
                      why,
                      line,
                      total,
                      match,
                      opcode.name(),
                      opcode.name()
                      ));
  endtask

  static task automatic expect_byte_mask(tb_env env, line_addr_t line, mask_t mask, string why);
    pin_req r = last_req(env, line, D2hWrInv);
    if (r == null || !r.pull_data_seen)
      env.model.error($sformatf("%s: line 0x%0h has no pulled WrInv data", why, line));
    else if (r.pull_byte_en != mask)
      env.model.error(
          $sformatf(
          "%s: line 0x%0h WrInv byte enables %h, expected %h", why, line, r.pull_byte_en, mask));
  endtask

  static function automatic mask_t partial_mask();
    mask_t mask = mask_t'(tb_rand::next()) & 64'h00ff_ff00_0fff_f0f0;
    return mask == '0 ? mask_t'(64'h10) : mask;
  endfunction

  static task automatic t_access_no_ways(tb_env env);
    no_ways_setup(env, "access_no_ways");
    for (int i = 0; i < 4; i++) begin
      line_addr_t miss = line_at(env, i, 8 + i, PickStreamTag + 5);
      line_addr_t owned = line_at(env, i, 16 + i, PickStreamTag + 5);
      line_addr_t shared = line_at(env, i, 24 + i, PickStreamTag + 5);
      mask_t      mask = partial_mask();
      eng_op      op;
      longint     from;

      // read miss
      from = env.cycle;
      env.read_line(2, miss, 1, op);
      expect_resp(env, op, AxiRespOkay, "read miss without ways");
      expect_only(env, miss, from, D2hRdCurr, "read miss without ways");
      expect_not_cached(env, miss, "read after a read miss without ways");

      // partial write miss
      from = env.cycle;
      env.write_bytes(2, miss, tb_rand::line(), mask, 1, op);
      expect_resp(env, op, AxiRespOkay, "partial write miss without ways");
      expect_only(env, miss, from, D2hWrInv, "partial write miss without ways");
      expect_byte_mask(env, miss, mask, "partial write miss without ways");
      expect_not_cached(env, miss, "read after a partial write without ways");

      // full-line write miss
      from = env.cycle;
      env.write_bytes(2, miss, tb_rand::line(), '1, 1, op);
      expect_resp(env, op, AxiRespOkay, "full-line write miss without ways");
      expect_only(env, miss, from, D2hItoMWr, "full-line write miss without ways");
      expect_not_cached(env, miss, "read after a full-line write without ways");

      // hits on a line partition 0 holds M
      env.write_bytes(1, owned, tb_rand::line(), '1, 1, op);
      from = env.cycle;
      env.read_line(2, owned, 1, op);
      expect_resp(env, op, AxiRespOkay, "read hit without ways");
      env.write_bytes(2, owned, tb_rand::line(), mask, 1, op);
      expect_resp(env, op, AxiRespOkay, "write hit without ways");
      env.read_line(1, owned, 1, op);
      if (reqs_any(env, owned, from) != 0)
        env.model.error($sformatf("line 0x%0h: hit without ways went to the host", owned));

      // read hit, then write, on a line partition 0 holds S
      env.read_line(1, shared, 1, op);
      from = env.cycle;
      env.read_line(2, shared, 1, op);
      expect_resp(env, op, AxiRespOkay, "read hit on S without ways");
      if (reqs_any(env, shared, from) != 0)
        env.model.error($sformatf("line 0x%0h: read hit on S without ways went to the host", shared
                        ));
      env.write_bytes(2, shared, tb_rand::line(), mask, 1, op);
      expect_resp(env, op, AxiRespOkay, "partial write on S without ways");
      expect_only(env, shared, from, D2hWrInv, "partial write on S without ways");
      expect_byte_mask(env, shared, mask, "partial write on S without ways");
      from = env.cycle;
      env.read_line(1, shared, 1, op);
      expect_only(env, shared, from, D2hRdShared, "read after a write on S without ways");
    end
    env.model.noalloc_window = 0;
    env.finish();
  endtask

  // ===========================================================================
  // Atomics of a partition with way mask zero
  // ===========================================================================
  // An atomic hit on a line another partition holds M is served in that way.
  // An atomic miss has no way to install its line in, so it is answered
  // SLVERR, sends no host request and installs no line. An atomic hit of the
  // same ID issued right behind it is answered after it.
  static task automatic wait_atomic(tb_env env, eng_op op, string why);
    longint start = env.cycle;
    while (!op.done && env.cycle - start < longint'(PickAtomicWait)) env.wait_cycles(1);
    if (!op.done) begin
      env.report_outstanding();
      $fatal(1, "[%0d] %s: %s: %s issued at %0d not answered within %0d cycles", env.cycle,
             env.test_name, why, op.name(), op.t_addr, PickAtomicWait);
    end
    $display("[%0d] %s: %s: %s answered B %s in %0d cycles", env.cycle, env.test_name, why,
             op.name(), op.bresp.name(), op.t_end - op.t_addr);
  endtask

  static task automatic t_atomic_no_ways(tb_env env);
    logic [5:0] atops[4] = '{6'b100000, 6'b010000, 6'b110000, 6'b100110};
    no_ways_setup(env, "atomic_no_ways");

    // hits on lines partition 0 holds M
    for (int i = 0; i < 4; i++) begin
      line_addr_t line = line_at(env, i, 24 + i, PickStreamTag + 6);
      eng_op      op;
      longint     from;
      env.write_bytes(1, line, tb_rand::line(), '1, 1, op);
      from = env.cycle;
      op = env.ports[2].atomic(paddr_of(line) + PaddrWidth'(8 * i), atops[i], 3,
                               128'(tb_rand::next()), '0, axi_id_t'('h25));
      env.ports[2].push(op);
      wait_atomic(env, op, "atomic hit without ways");
      expect_resp(env, op, AxiRespOkay, "atomic hit without ways");
      if (reqs_any(env, line, from) != 0)
        env.model.error($sformatf("line 0x%0h: atomic hit without ways went to the host", line));
    end

    // misses, each followed by a hit of the same ID
    for (int i = 0; i < 4; i++) begin
      line_addr_t line = line_at(env, i, 32 + i, PickStreamTag + 6);
      line_addr_t held = line_at(env, i, 40 + i, PickStreamTag + 6);
      eng_op      op;
      eng_op      next;
      longint     from;
      env.write_bytes(1, held, tb_rand::line(), '1, 1, op);
      from = env.cycle;
      op = env.ports[2].atomic(paddr_of(line) + PaddrWidth'(16 + 8 * i), atops[i], 3,
                               128'(tb_rand::next()), '0, axi_id_t'('h26));
      next = env.ports[2].atomic(paddr_of(held) + PaddrWidth'(8 * i), atops[(i+1)%4], 3,
                                 128'(tb_rand::next()), '0, axi_id_t'('h26));
      env.ports[2].push(op);
      env.ports[2].push(next);
      wait_atomic(env, op, "atomic miss without ways");
      wait_atomic(env, next, "atomic hit behind a miss of its ID");
      expect_resp(env, op, AxiRespSlvErr, "atomic miss without ways");
      if (op.need_r && (op.rresp.size() != 1 || op.rresp[0] != AxiRespSlvErr))
        env.model.error($sformatf(
                        "%s: atomic miss without ways returned R %s",
                        op.name(),
                        op.rresp.size() == 0 ? "none" : op.rresp[0].name()
                        ));
      expect_resp(env, next, AxiRespOkay, "atomic hit behind a miss of its ID");
      if (next.t_end < op.t_end || (op.need_r && next.need_r && next.t_first < op.t_first))
        env.model.error($sformatf(
                        "%s answered at %0d, before %s of its ID at %0d",
                        next.name(),
                        next.t_end,
                        op.name(),
                        op.t_end
                        ));
      if (reqs_any(env, line, from) != 0)
        env.model.error($sformatf("line 0x%0h: atomic miss without ways went to the host", line));
      if (reqs_any(env, held, from) != 0)
        env.model.error($sformatf("line 0x%0h: atomic hit without ways went to the host", held));
      expect_not_cached(env, line, "read after an atomic miss without ways");
    end
    env.model.noalloc_window = 0;
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_pick_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "starve_snoop_partial": t_starve_snoop_partial(env);
      "starve_snoop_written": t_starve_snoop_written(env);
      "starve_flush_partial": t_starve_flush_partial(env);
      "access_no_ways":       t_access_no_ways(env);
      "atomic_no_ways":       t_atomic_no_ways(env);
      default:                found = 0;
    endcase
  endtask
