// -----------------------------------------------------------------------------
// tests_ready.svh : address ready after an AR and an AW in one cycle
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int ReadyRounds = 6;
  localparam int ReadyIdleCycles = 30;
  localparam int ReadyPairCycles = 200;
  localparam int ReadyReadId = 'h31;
  localparam int ReadyWriteId = 'h32;
  localparam line_addr_t ReadyPageLines = 64;

  // ===========================================================================
  // Early ready drop
  // ===========================================================================
  // An AR and an AW burst are presented together on an idle port, each
  // followed by a one-line burst of its ID. When either burst takes half or
  // more of the 32 line requests, arready and awready may be low in the next
  // cycle, and as the port is never full here both must be high in the cycle
  // after. The follow-up bursts are then accepted by that cycle, and every
  // burst is answered in ID order with the data the model expects.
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
      env.wait_cycles(3);

      // Ready from the pins
      if (!agent.pair_arready[0] || !agent.pair_awready[0]) begin
        early++;
        if (!half)
          env.model.error($sformatf(
                          "round %0d: ready low after bursts of %0d and %0d lines on an idle port",
                          round,
                          reads,
                          writes
                          ));
      end
      if (!agent.pair_arready[1] || !agent.pair_awready[1])
        env.model.error($sformatf(
                        "round %0d: arready %0b awready %0b two cycles after the pair at %0d",
                        round,
                        agent.pair_arready[1],
                        agent.pair_awready[1],
                        pair
                        ));

      // Follow-up bursts accepted by then, and answers in ID order
      env.wait_op(ar);
      env.wait_op(aw);
      env.wait_op(ar_next);
      env.wait_op(aw_next);
      if (ar_next.t_addr > pair + 2 || aw_next.t_addr > pair + 2)
        env.model.error($sformatf(
                        "round %0d: follow-up AR at %0d and AW at %0d, after the pair at %0d",
                        round,
                        ar_next.t_addr,
                        aw_next.t_addr,
                        pair
                        ));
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
