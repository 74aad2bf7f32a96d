// -----------------------------------------------------------------------------
// tests_pipe.svh : top-level tests of pipeline model cases
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Bounds and helpers
  // ===========================================================================
  // Cycles from a GO to the replay's B and to the next credit request. The
  // host and fill path take about ten, the rest is margin for the pick.
  localparam int PipeReplayBound = 100;
  localparam int PipeCreditBound = 100;
  localparam int PipeHostLatency = 40;
  localparam int PipeProbeWindow = 150;
  localparam int PipeProbeFull = 100;

  static function automatic longint go_of(tb_env env, line_addr_t line, longint from,
                                          d2h_req_opcode_e op);
    foreach (env.model.req_history[i])
    if (env.model.req_history[i].req.addr == line && env.model.req_history[i].time_sent >= from &&
          env.model.req_history[i].req.opcode == op)
      return env.model.req_history[i].time_go;
    return -1;
  endfunction

  static function automatic longint sent_of(tb_env env, line_addr_t line, longint from,
                                            d2h_req_opcode_e op);
    foreach (env.model.req_history[i])
    if (env.model.req_history[i].req.addr == line && env.model.req_history[i].time_sent >= from &&
          env.model.req_history[i].req.opcode == op)
      return env.model.req_history[i].time_sent;
    return -1;
  endfunction

  // Partition credits seen from outside: with every read answered late, as
  // many distinct-line misses reach the host as the partition has credits,
  // and the rest wait and count tracker-full cycles.
  static task automatic expect_credits(tb_env env, int part, int credits, int tag, string why);
    int          reads = credits + 2;
    int unsigned saved_hold = env.host.hold_shared_cycles;
    longint      from;
    longint      full_before;
    longint      full_after;
    int          sent = 0;
    eng_op       ops[$];
    env.wait_quiet();
    env.read_counter(part, CountFull, full_before);
    env.host.hold_shared_cycles = 300;
    from = env.cycle;
    for (int i = 0; i < reads; i++) begin
      int    port = port_of(env, i % 2);
      eng_op op = env.ports[port].read_line(line_at(env, i % 4, 60 + i, tag), 1, axi_id_t'('h50 + i));
      env.ports[port].push(op);
      ops.push_back(op);
    end
    env.wait_cycles(PipeProbeWindow);
    for (int i = 0; i < reads; i++)
      if (sent_of(env, line_at(env, i % 4, 60 + i, tag), from, D2hRdShared) >= 0) sent++;
    env.read_counter(part, CountFull, full_after);
    if (sent != credits)
      env.model.error(
          $sformatf(
          "%s: %0d of %0d reads reached the host with %0d credits", why, sent, reads, credits));
    if (full_after - full_before < longint'(PipeProbeFull))
      env.model.error($sformatf(
                      "%s: %0d tracker-full cycles in a %0d-cycle window with reads waiting",
                      why,
                      full_after - full_before,
                      PipeProbeWindow
                      ));
    $display("[%0d] %s: %s, %0d of %0d reads sent in %0d cycles, %0d tracker-full cycles",
             env.cycle, env.test_name, why, sent, reads, PipeProbeWindow, full_after - full_before);
    env.host.hold_shared_cycles = saved_hold;
    foreach (ops[i]) env.wait_op(ops[i], 5000);
  endtask

  // ===========================================================================
  // Replay swap in the request stage
  // ===========================================================================
  // One credit, held by a partial write whose RdOwn the host answers late.
  // The port's next read waits at the head of its request stage for that
  // credit, so the write's replay is accepted behind it and must be swapped
  // ahead. Without the swap neither completes.
  static task automatic t_p7_replay_swap(tb_env env);
    int part = 0;
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = PipeHostLatency;
    start_up(env);
    env.set_trackers(part, 0, 1);

    for (int round = 0; round < 2; round++) begin
      int         port = port_of(env, round);
      line_addr_t held = line_at(env, round, 21, 1300);
      line_addr_t next = line_at(env, round, 22, 1300);
      longint     from = env.cycle;
      longint     full_before;
      longint     full_after;
      longint     go;
      longint     next_sent;
      eng_op      write;
      eng_op      read;

      // write holds the credit until its replay
      env.host.hold_own_cycles = 300;
      env.read_counter(part, CountFull, full_before);
      write = env.ports[port].write_bytes(held, tb_rand::line(), 64'h00ff_0000_0f0f_00f0, 1,
                                          axi_id_t'('h21));
      env.ports[port].push(write);
      wait_req(env, held, from, D2hRdOwn);

      // next request at the head, waiting for the credit
      read = env.ports[port].read_line(next, 1, axi_id_t'('h22));
      env.ports[port].push(read);
      env.wait_cycles(PipeProbeWindow);
      env.read_counter(part, CountFull, full_after);
      if (reqs_any(env, next, from) != 0)
        env.model.error($sformatf(
                        "round %0d: read sent while the write holds the only credit", round));
      if (full_after - full_before < longint'(PipeProbeFull))
        env.model.error($sformatf(
                        "round %0d: %0d tracker-full cycles while the read waits %0d cycles",
                        round,
                        full_after - full_before,
                        PipeProbeWindow
                        ));

      // replay and the waiting read both complete
      env.wait_op(write, 2000);
      env.wait_op(read, 2000);
      env.host.hold_own_cycles = 0;
      expect_resp(env, write, AxiRespOkay, "replayed write");
      expect_resp(env, read, AxiRespOkay, "read behind the replay");
      go        = go_of(env, held, from, D2hRdOwn);
      next_sent = sent_of(env, next, from, D2hRdShared);
      if (go < 0 || write.t_end - go > longint'(PipeReplayBound))
        env.model.error($sformatf(
                        "round %0d: write done at %0d, GO at %0d, bound %0d cycles",
                        round,
                        write.t_end,
                        go,
                        PipeReplayBound
                        ));
      if (next_sent < go || next_sent - go > longint'(PipeCreditBound))
        env.model.error($sformatf(
                        "round %0d: read sent at %0d, GO of the write at %0d, bound %0d cycles",
                        round,
                        next_sent,
                        go,
                        PipeCreditBound
                        ));

      $display("[%0d] %s: round %0d, RdOwn sent %0d, GO %0d, write B %0d, next read sent %0d",
               env.cycle, env.test_name, round, sent_of(env, held, from, D2hRdOwn), go,
               write.t_end, next_sent);

      // the credit is back exactly once
      expect_credits(env, part, 1, 1320 + round, $sformatf("round %0d", round));
    end

    env.set_trackers(part, 0, int'(env.cfg.num_trackers));
    env.finish();
  endtask

  // ===========================================================================
  // Early credit of a read with a merged request
  // ===========================================================================
  // Two credits. A read miss holds one, and a second port's read of the line
  // takes the other and gives it back as it merges. The read's fill grant
  // must then keep the tracker's credit until the settle, so the partition
  // still has exactly two credits afterwards.
  static task automatic t_p10_merge_credit(tb_env env);
    int part = 0;
    int first = port_of(env, 0);
    int second = port_of(env, 1);
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = PipeHostLatency;
    start_up(env);
    env.model.strict_merge = 1;
    env.set_trackers(part, 0, 2);
    expect_credits(env, part, 2, 1330, "before the merges");

    for (int round = 0; round < 4; round++) begin
      line_addr_t line = line_at(env, round, 30 + round, 1310);
      longint     from = env.cycle;
      int         merges = env.model.merges;
      eng_op      primary;
      eng_op      merged;

      env.host.hold_shared_cycles = 200;
      primary = env.ports[first].read_line(line, 1, axi_id_t'('h31));
      env.ports[first].push(primary);
      wait_req(env, line, from, D2hRdShared);
      merged = env.ports[second].read_line(line, 1, axi_id_t'('h32));
      env.ports[second].push(merged);
      env.wait_op(primary, 2000);
      env.wait_op(merged, 2000);
      env.host.hold_shared_cycles = 0;

      expect_resp(env, primary, AxiRespOkay, "primary read");
      expect_resp(env, merged, AxiRespOkay, "merged read");
      if (reqs_any(env, line, from) != 1)
        env.model.error(
            $sformatf(
            "round %0d: %0d requests for two reads of one line", round, reqs_any(env, line, from)));
      if (env.model.merges - merges != 1)
        env.model.error($sformatf(
                        "round %0d: %0d merges, expected 1", round, env.model.merges - merges));

      $display("[%0d] %s: round %0d, %0d request for the line, reads done at %0d and %0d",
               env.cycle, env.test_name, round, reqs_any(env, line, from), primary.t_end,
               merged.t_end);
      expect_credits(env, part, 2, 1340 + round, $sformatf("after merge %0d", round));
    end

    env.set_trackers(part, 0, int'(env.cfg.num_trackers));
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_pipe_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "p7_replay_swap":   t_p7_replay_swap(env);
      "p10_merge_credit": t_p10_merge_credit(env);
      default:            found = 0;
    endcase
  endtask
