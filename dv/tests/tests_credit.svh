// -----------------------------------------------------------------------------
// tests_credit.svh : D2H credits returned at start-up and after reset
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  localparam int CreditFullCount = 64;
  localparam int CreditFullExtra = 16;
  localparam int CreditSettle = 400;

  // First read and write after a release, each needing a D2H Req credit
  static task automatic credit_first_ops(tb_env env, line_addr_t line, string what);
    eng_op       read_op;
    eng_op       write_op;
    int unsigned err_pct = env.cfg.go_err_pct;
    int unsigned err_own_pct = env.cfg.go_err_own_pct;
    int unsigned err_wr_pct = env.cfg.go_err_wr_pct;

    // A GO-Err on these two would end them SLVERR, so the host draws none
    env.cfg.go_err_pct     = 0;
    env.cfg.go_err_own_pct = 0;
    env.cfg.go_err_wr_pct  = 0;
    read_op  = env.port_agent(0).read_line(line, 1, 8'h61);
    write_op = env.port_agent(1).write_bytes(line + 1, tb_rand::line(), 64'hff00, 1, 8'h62);
    env.port_agent(0).push(read_op);
    env.port_agent(1).push(write_op);
    env.wait_op(read_op, 4000);
    env.wait_op(write_op, 4000);
    env.cfg.go_err_pct     = err_pct;
    env.cfg.go_err_own_pct = err_own_pct;
    env.cfg.go_err_wr_pct  = err_wr_pct;
    expect_resp(env, read_op, AxiRespOkay, what);
    expect_resp(env, write_op, AxiRespOkay, what);
  endtask

  // Messages of one D2H channel, once they have stopped for the settle time
  static task automatic settled_messages(tb_env env, int channel, output longint count);
    longint last_change = env.cycle;
    count = env.host.messages_in[channel];
    while (env.cycle - last_change < longint'(CreditSettle)) begin
      env.wait_cycles(1);
      if (env.host.messages_in[channel] != count) begin
        count       = env.host.messages_in[channel];
        last_change = env.cycle;
      end
    end
  endtask

  static task automatic expect_credit_limit(tb_env env, int channel, string what);
    longint count;
    settled_messages(env, channel, count);
    $display("[%0d] %s: %0d %s messages on the initial credits", env.cycle, env.test_name, count,
             what);
    if (count != longint'(CreditFullCount))
      env.model.error(
          $sformatf("%s: %0d messages sent on %0d initial credits", what, count, CreditFullCount));
  endtask

  // ===========================================================================
  // One credit per D2H channel
  // ===========================================================================
  // The host gives one credit on each D2H channel and returns one for every
  // message. A credit lost at start-up leaves the block with none, so the first
  // read after each release hangs. The second round starts with a reset in the
  // middle of random traffic.
  static task automatic t_credit_single(tb_env env);
    line_addr_t  base = line_at(env, 0, 0, 2400);
    int unsigned credits = 1;
    int unsigned cycles = 4000;
    void'($value$plusargs("D2H_CREDITS=%d", credits));
    void'($value$plusargs("CYCLES=%d", cycles));
    env.cfg.d2h_init_credits = credits;
    env.cfg.go_i_pct         = 3;
    env.cfg.go_err_pct       = 2;
    env.cfg.go_err_own_pct   = 2;
    env.cfg.go_err_wr_pct    = 2;
    env.cfg.go_err_ev_pct    = 1;
    env.cfg.go_m_pct         = 30;
    start_up(env);
    credit_first_ops(env, base + line_addr_t'(200), "first access after power-on");

    for (int round = 0; round < 2; round++) begin
      longint requests = env.host.messages_in[0];
      random_traffic(env, base, 12, 1);
      cpu_traffic(env, base, 1);
      if (round == 1) begin
        env.wait_cycles(int'(cycles) / 2);
        env.reset_dut(4);
        credit_first_ops(env, base + line_addr_t'(210), "first access after a reset in traffic");
        requests = env.host.messages_in[0];
      end
      env.wait_cycles(int'(cycles));
      if (env.host.messages_in[0] == requests)
        env.model.error($sformatf("round %0d: no D2H Req in %0d cycles of traffic", round, cycles));
      env.stop_traffic();
      env.wait_quiet();
    end
    env.finish();
  endtask

  // ===========================================================================
  // All 64 credits of every D2H channel
  // ===========================================================================
  // The host returns 64 credits per channel in the first 64 cycles it may and
  // then withholds the credits of the messages it receives. Each channel must
  // then carry exactly 64 messages out of 80 offered: RdCurr reads on D2H Req,
  // snoop answers without data on D2H Rsp, and data forwarded from M lines on
  // D2H Data, where the H2D Req credits must stop while 16 snoops wait for
  // their data. The second round starts with a reset in the middle of traffic.
  static task automatic credit_full_round(tb_env env, line_addr_t base);
    int         total = CreditFullCount + CreditFullExtra;
    eng_op      ops[$];
    host_txn    snoops[$];
    line_addr_t quiet_lines = base + line_addr_t'(2 * total);

    // D2H Req
    for (int i = 0; i < total; i++) begin
      int    port = i % int'(env.cfg.num_ports);
      eng_op op = env.port_agent(port).read_line(base + line_addr_t'(i), 0, axi_id_t'('h40 + i % 8));
      env.port_agent(port).push(op);
      ops.push_back(op);
    end
    expect_credit_limit(env, 0, "D2H Req");
    env.host.hold_owed[0] = 0;
    foreach (ops[i]) env.wait_op(ops[i]);
    ops.delete();

    // D2H Rsp
    for (int i = 0; i < total; i++)
      snoops.push_back(env.host.snoop(quiet_lines + line_addr_t'(i), SnpInv));
    expect_credit_limit(env, 1, "D2H Rsp");
    env.host.hold_owed[1] = 0;
    foreach (snoops[i]) env.wait_txn(snoops[i]);
    snoops.delete();

    // D2H Data
    for (int i = 0; i < total; i++) begin
      int    port = i % int'(env.cfg.num_ports);
      eng_op op = env.port_agent(port).write_bytes(base + line_addr_t'(i), tb_rand::line(), '1, 1,
                                                   axi_id_t'('h50 + i % 8));
      env.port_agent(port).push(op);
      ops.push_back(op);
    end
    foreach (ops[i]) env.wait_op(ops[i]);
    if (env.host.messages_in[2] != 0)
      env.model.error($sformatf("%0d D2H Data messages before the snoops", env.host.messages_in[2]
                      ));
    for (int i = 0; i < total; i++)
      snoops.push_back(env.host.snoop(base + line_addr_t'(i), SnpInv));
    expect_credit_limit(env, 2, "D2H Data");
    env.host.hold_owed[2] = 0;
    foreach (snoops[i]) env.wait_txn(snoops[i]);
  endtask

  static task automatic t_credit_full(tb_env env);
    line_addr_t base = line_at(env, 0, 0, 2500);
    env.cfg.d2h_init_credits     = CreditFullCount;
    env.host.check_snoop_credits = 1;
    for (int c = 0; c < 3; c++) env.host.hold_owed[c] = 1;
    start_up(env);
    credit_full_round(env, base);

    random_traffic(env, base, 12, 1);
    cpu_traffic(env, base, 1);
    env.wait_cycles(2000);
    env.stop_traffic();
    for (int c = 0; c < 3; c++) env.host.hold_owed[c] = 1;
    env.reset_dut(4);
    env.wait_cycles(40);
    credit_full_round(env, base + line_addr_t'(1024));
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_credit_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "credit_single": t_credit_single(env);
      "credit_full":   t_credit_full(env);
      default:         found = 0;
    endcase
  endtask
