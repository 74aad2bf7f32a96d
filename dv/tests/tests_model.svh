// -----------------------------------------------------------------------------
// tests_model.svh : cases the reference model once accepted too widely
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int ModelRounds = 4;
  localparam int ModelHoldCycles = 1500;
  localparam int ModelSeenTries = 20;
  localparam int ModelRWaitCycles = 2000;
  localparam int ModelHeldId = 'h5a;
  localparam int ModelLaterId = 'h5b;
  localparam int ModelAtomicId = 'h9c;
  localparam mask_t ModelPartialMask = 64'h0ff0_00ff_ff00_0ff0;
  localparam mask_t ModelHeldMask = 64'h00ff_ff00_ff00_0ff0;
  localparam mask_t ModelFetchMask = 64'h0000_0000_0000_000f;
  localparam int ModelAtomicByte = 16;

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  // Once the line is quiet the model must hold one value for it, checked
  // before any read narrows its history, and the read must show that value
  static task automatic model_single_value(tb_env env, line_addr_t line, string why);
    eng_op op;
    line_t value;
    line_t seen;
    env.wait_quiet();
    if (!env.model.current(line, value)) begin
      env.model.error($sformatf("%s: the model holds more than one value for line 0x%0h", why, line
                      ));
      return;
    end
    env.read_line(0, line, 1, op);
    seen = {op.rdata[1], op.rdata[0]};
    for (int b = 0; b < LineBytesTb; b++)
      if (seen[b*8+:8] !== value[b*8+:8]) begin
        env.model.error($sformatf(
                        "%s: line 0x%0h byte %0d read %02h, the model holds %02h",
                        why,
                        line,
                        b,
                        seen[b*8+:8],
                        value[b*8+:8]
                        ));
        return;
      end
  endtask

  // Older write of an ID held on a slow RdOwn, so later writes of that ID
  // are performed but answered late
  static task automatic model_hold_id(tb_env env, line_addr_t slow, axi_id_t id,
                                      output eng_op first);
    pin_req fetch;
    env.host.hold_own_cycles = ModelHoldCycles;
    first = env.port_agent(0).write_bytes(slow, tb_rand::line(), 64'h0f0f, 1, id);
    env.port_agent(0).push(first);
    wait_request(env, slow, D2hRdOwn, fetch);
    env.host.hold_own_cycles = 0;
  endtask

  // Line owned and dirty, then evicted by a write of port 1 to another line
  // of its set, with the DirtyEvict answered GO-Err
  static task automatic model_drop_line(tb_env env, int round, line_addr_t line,
                                        line_addr_t neighbour, longint from, output pin_req evict);
    eng_op op;
    env.cfg.go_err_ev_pct = 100;
    op = env.port_agent(1).write_bytes(neighbour, tb_rand::line(), 64'hf0, 1, axi_id_t'(8'h12));
    env.port_agent(1).push(op);
    wait_go(env, line, D2hDirtyEvict, from, evict);
    env.cfg.go_err_ev_pct = 0;
    env.wait_op(op);
    if (evict.go_state != GoErr)
      env.model.error(
          $sformatf(
          "round %0d: DirtyEvict of line 0x%0h answered GO-%s", round, line, evict.go_state.name()
          ));
  endtask

  // Port 1 fetches the dropped line again, with a partial write or a read
  static task automatic model_fetch_again(tb_env env, int round, line_addr_t line, pin_req evict);
    eng_op op;
    if (round % 2 == 0) env.write_bytes(1, line, tb_rand::line(), ModelFetchMask, 1, op);
    else env.read_line(1, line, 1, op);
    if (reqs_any(env, line, evict.time_go) == 0)
      env.model.error($sformatf(
                      "round %0d: line 0x%0h not fetched again after the drop", round, line));
  endtask

  static task automatic model_setup(tb_env env);
    int part = part_of(env, 1);
    start_up(env);
    env.set_port_part(port_of(env, 0), part);
    env.set_port_part(port_of(env, 1), part);
    env.set_way_mask(part, 8'h01);
  endtask

  // ===========================================================================
  // Full-line write after a partial write of the same port
  // ===========================================================================
  // Port 0 writes part of line A (P) and then the whole line (F), both
  // allocating or F without allocating. In even rounds A is held M, P is
  // performed at once and its B waits behind an older write of its ID, so F
  // is answered first. In odd rounds A misses and P waits on a held RdOwn,
  // with F held behind it in the port. F is performed after P in both, so
  // once F is answered no byte of P may be read.
  static task automatic t_model_full_line_after_partial(tb_env env);
    model_setup(env);
    for (int round = 0; round < ModelRounds; round++) begin
      line_addr_t line     = line_at(env, round, 12 + round, 3500);
      line_addr_t slow     = line_at(env, (round + 1) % 4, 12 + round, 3502);
      bit         owned    = (round % 2 == 0);
      bit         full_alloc = (round < 2);
      axi_id_t    held_id  = axi_id_t'(ModelHeldId + 2 * round);
      axi_id_t    later_id = axi_id_t'(ModelLaterId + 2 * round);
      eng_op      first = null;
      eng_op      partial;
      eng_op      full;
      eng_op      op;
      pin_req     fetch;

      if (owned) begin
        env.write_bytes(1, line, tb_rand::line(), '1, 1, op);
        env.wait_quiet();
        model_hold_id(env, slow, held_id, first);
      end else begin
        env.host.hold_own_cycles = ModelHoldCycles;
      end

      partial = env.port_agent(0).write_bytes(line, tb_rand::line(), ModelPartialMask, 1, held_id);
      env.port_agent(0).push(partial);
      if (!owned) begin
        wait_request(env, line, D2hRdOwn, fetch);
        env.host.hold_own_cycles = 0;
      end
      full = env.port_agent(0).write_bytes(line, tb_rand::line(), '1, full_alloc, later_id);
      env.port_agent(0).push(full);
      env.wait_op(full);
      expect_resp(env, full, AxiRespOkay, "full-line write");
      if (owned && partial.done)
        env.model.error($sformatf(
                        "round %0d: the partial write was answered before the full line", round));

      // Read at once after F, and again after both answers
      env.read_line(1, line, 1, op);
      if (first != null) env.wait_op(first);
      env.wait_op(partial);
      expect_resp(env, partial, AxiRespOkay, "partial write");
      model_single_value(env, line, $sformatf("round %0d", round));
    end
    env.set_way_mask(part_of(env, 1), 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Write lost with a dropped line
  // ===========================================================================
  // Port 0 writes line A (W) while an older write of its ID waits, and W is
  // read back, so it was performed in the cache. The DirtyEvict of A is
  // answered GO-Err, and port 1 fetches A again before W's B. W went with the
  // dropped data, so its bytes hold the host's value from the drop on.
  static task automatic t_model_dropped_write(tb_env env);
    model_setup(env);
    for (int round = 0; round < ModelRounds; round++) begin
      line_addr_t line      = line_at(env, round, 20 + round, 3510);
      line_addr_t neighbour = line_at(env, round, 20 + round, 3511);
      line_addr_t slow      = line_at(env, (round + 1) % 4, 20 + round, 3512);
      line_t      held_data = tb_rand::line();
      axi_id_t    held_id   = axi_id_t'(ModelHeldId + 2 * round);
      eng_op      first;
      eng_op      held;
      eng_op      op;
      pin_req     evict;
      bit         seen = 0;
      longint     seen_at;

      env.write_bytes(1, line, tb_rand::line(), '1, 1, op);
      env.wait_quiet();
      model_hold_id(env, slow, held_id, first);

      held = env.port_agent(0).write_bytes(line, held_data, ModelHeldMask, 1, held_id);
      env.port_agent(0).push(held);
      for (int k = 0; k < ModelSeenTries && !seen; k++) begin
        env.read_line(1, line, 1, op);
        seen = bytes_match({op.rdata[1], op.rdata[0]}, held_data, ModelHeldMask);
      end
      seen_at = env.cycle;
      if (!seen)
        env.model.error($sformatf("round %0d: W never read back from line 0x%0h", round, line));

      model_drop_line(env, round, line, neighbour, seen_at, evict);
      model_fetch_again(env, round, line, evict);
      if (held.done)
        env.model.error($sformatf("round %0d: W's B came before the line was fetched again", round
                        ));

      // Reads before and after W's B
      env.read_line(1, line, 1, op);
      env.wait_op(first);
      env.wait_op(held);
      expect_resp(env, held, AxiRespOkay, "write lost with the dropped line");
      model_single_value(env, line, $sformatf("round %0d", round));
    end
    env.set_way_mask(part_of(env, 1), 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Atomic performed before its line was dropped
  // ===========================================================================
  // Port 0 runs an atomic with R on line A, held M, and holds its B channel,
  // so R arrives while B waits. The DirtyEvict of A is answered GO-Err and
  // port 1 fetches A again before the B. The atomic was performed before the
  // eviction, so R carries the value it was issued against, and its result
  // left with the dropped line.
  static task automatic t_model_atomic_dropped_line(tb_env env);
    logic [5:0] atops[ModelRounds] = '{6'b100000, 6'b110000, 6'b110001, 6'b101010};
    int         sizes[ModelRounds] = '{3, 3, 4, 2};
    model_setup(env);
    for (int round = 0; round < ModelRounds; round++) begin
      line_addr_t line      = line_at(env, round, 28 + round, 3520);
      line_addr_t neighbour = line_at(env, round, 28 + round, 3521);
      logic [PaddrWidth-1:0] addr = paddr_of(line) + PaddrWidth'(ModelAtomicByte);
      logic [127:0] operand = {tb_rand::next(), tb_rand::next()};
      line_t      value;
      eng_op      atomic;
      eng_op      op;
      pin_req     evict;
      longint     start;

      env.write_bytes(1, line, tb_rand::line(), '1, 1, op);
      env.wait_quiet();
      // compare equal in its round, so the swap is written
      if (atops[round] == 6'b110001 && env.model.current(line, value))
        for (int k = 0; k < (1 << sizes[round]) / 2; k++)
        operand[k*8+:8] = value[(ModelAtomicByte+k)*8+:8];

      env.ports[0].hold_b = 1;
      atomic = env.port_agent(0).atomic(addr, atops[round], sizes[round], operand,
                                        {tb_rand::next(), tb_rand::next()}, axi_id_t'(ModelAtomicId + round));
      env.port_agent(0).push(atomic);
      start = env.cycle;
      while (!atomic.got_r) begin
        env.wait_cycles(1);
        if (env.cycle - start > longint'(ModelRWaitCycles)) begin
          env.report_outstanding();
          $fatal(1, "[%0d] %s: no R for %s", env.cycle, env.test_name, atomic.name());
        end
      end

      model_drop_line(env, round, line, neighbour, env.cycle, evict);
      model_fetch_again(env, round, line, evict);
      if (atomic.got_b)
        env.model.error($sformatf(
                        "round %0d: the atomic's B came before the line was fetched again", round));

      env.ports[0].hold_b = 0;
      env.wait_op(atomic);
      expect_resp(env, atomic, AxiRespOkay, "atomic before the drop");
      model_single_value(env, line, $sformatf("round %0d", round));
    end
    env.set_way_mask(part_of(env, 1), 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_model_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "model_full_line_after_partial": t_model_full_line_after_partial(env);
      "model_dropped_write":           t_model_dropped_write(env);
      "model_atomic_dropped_line":     t_model_atomic_dropped_line(env);
      default:                         found = 0;
    endcase
  endtask
