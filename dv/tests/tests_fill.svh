// -----------------------------------------------------------------------------
// tests_fill.svh : reads of one set re-presented after their fills
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int FillSetRounds = 8;
  localparam int FillWayRounds = 4;
  localparam int FillWayReads = 8;
  localparam int FillOpCycles = 4000;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  static task automatic fill_host(tb_env env, int latency);
    env.cfg.fixed_latency = 1;
    env.cfg.fixed_lat     = latency;
  endtask

  static task automatic fill_expect_done(tb_env env, eng_op ops[$], int requests, int first_count,
                                         string why);
    foreach (ops[i]) begin
      env.wait_op(ops[i], FillOpCycles);
      expect_resp(env, ops[i], AxiRespOkay, why);
    end
    if (count_of(env, D2hRdShared) - first_count != requests)
      env.model.error($sformatf(
                      "%s: %0d RdShared for %0d reads without snoops",
                      why,
                      count_of(
                          env, D2hRdShared
                      ) - first_count,
                      requests
                      ));
  endtask

  // ===========================================================================
  // Two reads of one set with one allowed way
  // ===========================================================================
  // Ports 0 and 1 read lines X and Y of one set in one cycle while the
  // partition of every port may allocate way 0 only. A fill must keep its line
  // until its read has been re-presented and served, so each read is answered
  // after one RdShared. Without that, each fill is taken as the victim of the
  // other read's miss and the two reads are requested again for ever.
  static task automatic t_fill_reserve_set(tb_env env);
    start_up(env);
    env.set_way_mask(0, 8'h01);
    for (int round = 0; round < FillSetRounds; round++) begin
      int         bank = round % 4;
      int         set = 40 + round;
      line_addr_t x = line_at(env, bank, set, 600 + round);
      line_addr_t y = line_at(env, bank, set, 700 + round);
      int         first_count = count_of(env, D2hRdShared);
      eng_op      ops[$];
      fill_host(env, 17 + 3 * (round / 2));
      ops.push_back(env.port_agent(0).read_line(x, 1, 8'h05));
      ops.push_back(env.port_agent(1).read_line(y, 1, 8'h06));
      env.port_agent(0).push(ops[0]);
      env.port_agent(1).push(ops[1]);
      fill_expect_done(env, ops, 2, first_count, $sformatf("round %0d, one way", round));
    end
    env.set_way_mask(0, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Sixteen reads of one set with eight ways
  // ===========================================================================
  // Ports 0 and 1 each present eight reads with eight IDs, sixteen lines of
  // one set and bank in all, to a host that answers after a fixed 29 or 30
  // cycles. Every read is answered after one RdShared.
  static task automatic t_fill_reserve_ways(tb_env env);
    start_up(env);
    for (int round = 0; round < FillWayRounds; round++) begin
      int    bank = round % 4;
      int    set = 60 + round;
      int    first_count = count_of(env, D2hRdShared);
      eng_op ops[$];
      fill_host(env, 29 + round % 2);
      for (int i = 0; i < FillWayReads; i++) begin
        for (int p = 0; p < 2; p++) begin
          line_addr_t line = line_at(env, bank, set, 800 + 20 * round + 2 * i + p);
          eng_op      op = env.port_agent(p).read_line(line, 1, axi_id_t'(i));
          ops.push_back(op);
          env.port_agent(p).push(op);
        end
      end
      fill_expect_done(env, ops, 2 * FillWayReads, first_count, $sformatf(
                       "round %0d, eight ways", round));
    end
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_fill_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "fill_reserve_set":  t_fill_reserve_set(env);
      "fill_reserve_ways": t_fill_reserve_ways(env);
      default:             found = 0;
    endcase
  endtask
