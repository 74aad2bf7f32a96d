// -----------------------------------------------------------------------------
// tests_vcredit.svh : tracker credit shares over the A4 window
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int RefundWarmup = 3000;
  localparam int RefundWindow = 200000;
  localparam int RefundReads = 32;
  localparam int RefundPoolCap = 255;
  localparam int RefundEqualCap = 48;
  localparam int RefundSkews = 16;
  localparam line_addr_t RefundBase = line_addr_t'(46'h680_0000);
  localparam line_addr_t RefundSpan = line_addr_t'(46'h10_0000);

  // ===========================================================================
  // Credit shares with refunds at the deficit cap
  // ===========================================================================
  // Ports 0 and 1 of partition 0 each keep 32 distinct-line reads open against
  // a host at 144 cycles, so the partition's 32 trackers run short and credits
  // are refunded while a port's deficit is at its cap. The case is picked by
  // +SHARE or by the seed: weighted (3:1, reserve 0, pool cap 255) on odd
  // seeds and equal (1:1, pool cap 48) on even seeds. Port 1 starts up to 15
  // cycles after port 0, by the seed.
  static task automatic t_credit_refund_share(tb_env env);
    logic  [7:0] weights[8] = '{8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    string       variant;
    int          seed = test_seed();
    int unsigned warmup = RefundWarmup;
    int unsigned window = RefundWindow;
    int          skew = seed % RefundSkews;
    int          cap = RefundPoolCap;
    real         worst;
    longint      full_before;
    longint      full_after;

    if (!$value$plusargs("SHARE=%s", variant)) variant = (seed % 2 == 1) ? "weighted" : "equal";
    void'($value$plusargs("SHARE_WARMUP=%d", warmup));
    void'($value$plusargs("SHARE_WINDOW=%d", window));
    case (variant)
      "weighted": begin
        weights[0] = 8'd3;
        weights[1] = 8'd1;
      end
      "equal":  cap = RefundEqualCap;
      default:  env.model.error($sformatf("unknown share case %s", variant));
    endcase
    if (env.cfg.num_ports < 2) env.model.error("credit_refund_share needs two ports");

    fixed_host(env);
    env.cfg.max_reads = RefundReads;
    start_up(env);
    env.set_trackers(0, 0, cap);
    env.set_weights(weights);

    // Streams
    set_gen(env, 0, 2, RefundBase, 0, 1);
    env.wait_cycles(skew);
    set_gen(env, 1, 2, RefundBase + RefundSpan, 0, 1);
    env.wait_cycles(int'(warmup));

    // Window
    env.read_counter(0, CountFull, full_before);
    share_window(env, 0, 1, weights, int'(window), $sformatf("credit_refund_share %s", variant),
                 worst);
    env.read_counter(0, CountFull, full_after);
    $display(
        "credit_refund_share %s: weights %0d:%0d, cap %0d, skew %0d, window %0d to %0d, worst deviation %0.2f%%, %0d tracker-full cycles",
        variant, weights[0], weights[1], cap, skew, env.cycle - longint'(window), env.cycle, worst,
        full_after - full_before);
    if (full_after - full_before < longint'(window) / 4)
      env.model.error($sformatf(
                      "partition 0 was short of tracker credits in only %0d of %0d cycles",
                      full_after - full_before,
                      window
                      ));
    env.measure("credit_refund_share", worst);
    env.finish(worst <= real'(FairnessBound), $sformatf(
               "%s: a port was %0.2f%% off its credit share", variant, worst));
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_vcredit_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "credit_refund_share": t_credit_refund_share(env);
      default:               found = 0;
    endcase
  endtask
