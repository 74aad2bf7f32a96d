// -----------------------------------------------------------------------------
// tests_ready.svh : address ready after an AR and an AW in one cycle
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int ReadyRounds = 6;
  localparam int ReadyIdleCycles = 30;
  localparam int ReadyPairCycles = 200;
  localparam int ReadyWatchCycles = 64;
  localparam int ReadyReadId = 'h31;
  localparam int ReadyWriteId = 'h32;
  localparam line_addr_t ReadyPageLines = 64;

  // ===========================================================================
  // Ready after a pair
  // ===========================================================================
  // An AR and an AW burst are presented together on an idle port, each
  // followed by a one-line burst of its ID. Both readies are low in the cycle
  // after the pair when either burst takes half or more of the 32 line
  // requests, arready while the read burst is split, and awready from the
  // cycle after the follow-up AW through the last W beat of the write ahead of
  // it. Ready is compared with these rules in every cycle of a window after
  // the pair, each follow-up is accepted in the first cycle its ready is due,
  // and every burst is answered in ID order with the data the model expects.
  static task automatic t_ready_after_pair(tb_env env);
    int         ar_lines[ReadyRounds] = '{16, 1, 20, 2, 8, 24};
    int         aw_lines[ReadyRounds] = '{1, 16, 8, 2, 8, 4};
    eng_agent   agent = env.port_agent(0);
    line_addr_t base = line_at(env, 0, 0, 3600);
    int         early = 0;
    start_up(env);
    env.cfg.valid_gap_max = 0;
    base = (base + ReadyPageLines - 1) & ~(ReadyPageLines - 1);
    for (int round = 0; round < ReadyRounds; round++) begin
      line_addr_t read_line = base + line_addr_t'(2 * round) * ReadyPageLines;
      line_addr_t write_line = read_line + ReadyPageLines;
      int         reads = ar_lines[round];
      int         writes = aw_lines[round];
      bit         half;
      int         pairs;
      longint     start;
      longint     pair;
      longint     ar_due;
      longint     aw_due;
      longint     watch_end;
      bit         ar_seen[ReadyWatchCycles];
      bit         aw_seen[ReadyWatchCycles];
      bit         ar_wrong;
      bit         aw_wrong;
      eng_op      ar;
      eng_op      aw;
      eng_op      ar_next;
      eng_op      aw_next;

      env.wait_quiet();
      env.wait_cycles(ReadyIdleCycles);
      ar = agent.make(0, paddr_of(read_line), 2 * reads - 1, 5, AxiBurstIncr, 4'b1111,
                      axi_id_t'(ReadyReadId));
      aw = agent.make(1, paddr_of(write_line), 2 * writes - 1, 5, AxiBurstIncr, 4'b1111,
                      axi_id_t'(ReadyWriteId));
      ar_next = agent.read_line(read_line + line_addr_t'(reads), 1, axi_id_t'(ReadyReadId));
      aw_next = agent.write_line(write_line + line_addr_t'(writes), 1, axi_id_t'(ReadyWriteId));
      half = 2 * (reads > writes ? reads : writes) >= PortLineRequests;
      pairs = agent.pairs;
      agent.push(ar);
      agent.push(aw);
      agent.push(ar_next);
      agent.push(aw_next);

      start = env.cycle;
      while (agent.pairs == pairs) begin
        env.wait_cycles(1);
        if (env.cycle - start > longint'(ReadyPairCycles)) begin
          env.report_outstanding();
          $fatal(1, "[%0d] %s: round %0d, AR and AW never accepted in one cycle", env.cycle,
                 env.test_name, round);
        end
      end
      pair = agent.pair_cycle;

      // Ready pins, sampled mid-cycle
      for (int k = 0; k < ReadyWatchCycles; k++) begin
        @(negedge env.hvif.clk);
        if (env.cycle != pair + 1 + longint'(k))
          $fatal(
              1,
              "[%0d] %s: round %0d, ready sample %0d out of step with the pair at %0d",
              env.cycle,
              env.test_name,
              round,
              k,
              pair
          );
        ar_seen[k] = agent.vif.arready;
        aw_seen[k] = agent.vif.awready;
      end
      if (!ar_seen[0] || !aw_seen[0]) early++;

      // Follow-up bursts accepted once ready is due
      env.wait_op(ar);
      env.wait_op(aw);
      env.wait_op(ar_next);
      env.wait_op(aw_next);
      ar_due = pair + longint'(reads);
      if (half && ar_due < pair + 2) ar_due = pair + 2;
      aw_due = pair + (half ? 2 : 1);
      if (ar_next.t_addr != ar_due || aw_next.t_addr != aw_due)
        env.model.error($sformatf(
                        "round %0d: follow-up AR at %0d and AW at %0d, due at %0d and %0d",
                        round,
                        ar_next.t_addr,
                        aw_next.t_addr,
                        ar_due,
                        aw_due
                        ));
      watch_end = pair + longint'(ReadyWatchCycles);
      if (ar_due >= watch_end || aw.t_start >= watch_end)
        env.model.error($sformatf(
                        "round %0d: AR due at %0d or last W beat at %0d beyond the window of %0d",
                        round,
                        ar_due,
                        aw.t_start,
                        ReadyWatchCycles
                        ));

      // Ready in each cycle of the window
      ar_wrong = 0;
      aw_wrong = 0;
      for (int k = 0; k < ReadyWatchCycles; k++) begin
        longint cycle = pair + 1 + longint'(k);
        bit     drop = half && k == 0;
        bit     ar_high = !drop && cycle >= pair + longint'(reads);
        bit     aw_high = !drop && !(cycle > aw_next.t_addr && cycle <= aw.t_start);
        if (ar_seen[k] != ar_high && !ar_wrong) begin
          ar_wrong = 1;
          env.model.error($sformatf(
                          "round %0d: arready %0b at %0d, %0b due after the pair at %0d",
                          round,
                          ar_seen[k],
                          cycle,
                          ar_high,
                          pair
                          ));
        end
        if (aw_seen[k] != aw_high && !aw_wrong) begin
          aw_wrong = 1;
          env.model.error($sformatf(
                          "round %0d: awready %0b at %0d, %0b due after the pair at %0d",
                          round,
                          aw_seen[k],
                          cycle,
                          aw_high,
                          pair
                          ));
        end
      end

      // Answers in ID order
      if (ar_next.t_first <= ar.t_end)
        env.model.error($sformatf(
                        "round %0d: R of the later read before the end of the first", round));
      if (aw_next.t_end < aw.t_end)
        env.model.error($sformatf("round %0d: B of the later write before the first", round));
      expect_resp(env, ar, AxiRespOkay, "read of the pair");
      expect_resp(env, aw, AxiRespOkay, "write of the pair");
      expect_resp(env, ar_next, AxiRespOkay, "read after the pair");
      expect_resp(env, aw_next, AxiRespOkay, "write after the pair");
    end
    $display("%s: ready low in the cycle after %0d of %0d pairs", env.test_name, early,
             ReadyRounds);
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_ready_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "ready_after_pair": t_ready_after_pair(env);
      default:            found = 0;
    endcase
  endtask
