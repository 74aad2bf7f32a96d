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
  localparam int ModelWholeId = 'h6a;
  localparam int ModelEarlyId = 'ha4;
  localparam int ModelDecideByte = 4;
  localparam int ModelDecideSize = 2;
  localparam int ModelSettleCycles = 60;
  localparam int ModelSlowCycles = 800;
  localparam int ModelFillCycles = 150;
  localparam int ModelQuietHold = 500;
  localparam int ModelLongHold = RHeldCyclesTb + 100;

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

  // Offer the model bytes the design never sent, in the window given; it
  // must reject them, or accept them when legal is set
  static function automatic void model_probe(tb_env env, line_addr_t line, line_t value,
                                             mask_t mask, longint ts, longint te, bit legal,
                                             string why);
    int rejects = env.model.probe_rejects;
    env.model.probing = 1;
    void'(env.model.check_bytes(line, value, mask, ts, te, 0, "probe"));
    env.model.probing = 0;
    if (legal && env.model.probe_rejects != rejects)
      env.model.error($sformatf("%s: the model rejects it", why));
    if (!legal && env.model.probe_rejects == rejects)
      env.model.error($sformatf("%s: the model accepts it", why));
  endfunction

  // A response offered on a held channel shows the operation performed
  static task automatic model_wait_offer(tb_env env, int port, bit on_r, string why);
    eng_agent agent = env.port_agent(port);
    longint   start = env.cycle;
    while (!agent.vif.bvalid && !(on_r && agent.vif.rvalid)) begin
      env.wait_cycles(1);
      if (env.cycle - start > longint'(ModelRWaitCycles)) begin
        env.report_outstanding();
        $fatal(1, "[%0d] %s: %s never answered", env.cycle, env.test_name, why);
      end
    end
  endtask

  // Byte of the value the host wrote when it decided the GO-Err of evict
  static function automatic logic [7:0] model_host_byte(tb_env env, line_addr_t line, int b,
                                                        pin_req evict);
    line_hist h = env.model.get_hist(line);
    logic [7:0] value = 'x;
    longint latest = -1;
    foreach (h.byte_hist[b][i]) begin
      cand_t c = h.byte_hist[b][i];
      if (c.port != -1 || c.wid == 0 || c.start != c.fin || c.start < evict.time_sent) continue;
      if (c.start <= latest) continue;
      value  = c.val;
      latest = c.start;
    end
    return value;
  endfunction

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
  // Whole writes
  // ===========================================================================
  // Port 0 writes part of line A, held M, and holds its B channel, so the
  // write is performed while the model still holds it open. Port 1 then reads
  // A and must see the write at every byte it wrote. A line that shows the
  // write at one byte and the value it replaced at another never left the
  // bank, so the model must reject it, while the line from before the write
  // stays legal in the same window.
  static task automatic t_model_whole_write(tb_env env);
    mask_t masks[ModelRounds] = '{
        64'h0000_0000_0000_ff0f,
        64'hff00_0000_0000_00ff,
        ModelHeldMask,
        64'h0000_00ff_ff00_0000
    };
    start_up(env);
    for (int round = 0; round < ModelRounds; round++) begin
      line_addr_t line = line_at(env, round, 36 + round, 3530);
      eng_agent   agent = env.port_agent(0);
      line_t      data = tb_rand::line();
      line_t      earlier;
      line_t      seen;
      line_t      mixed;
      eng_op      write;
      eng_op      op;
      int         first = -1;
      int         last = -1;

      env.write_bytes(1, line, tb_rand::line(), '1, 1, op);
      env.wait_quiet();
      void'(env.model.current(line, earlier));
      for (int b = 0; b < LineBytesTb; b++)
      if (masks[round][b]) begin
        if (first < 0) first = b;
        last = b;
      end
      data[first*8+:8] = earlier[first*8+:8] ^ 8'ha5;
      data[last*8+:8]  = earlier[last*8+:8] ^ 8'h5a;

      agent.hold_b = 1;
      write = agent.write_bytes(line, data, masks[round], 1, axi_id_t'(ModelWholeId + round));
      agent.push(write);
      model_wait_offer(env, 0, 0, write.name());
      env.read_line(1, line, 1, op);
      seen = {op.rdata[1], op.rdata[0]};
      if (!bytes_match(seen, data, masks[round]))
        env.model.error($sformatf(
                        "round %0d: port 1 did not read the write whose B was offered", round));

      mixed = seen;
      mixed[last*8+:8] = earlier[last*8+:8];
      model_probe(env, line, mixed, '1, op.t_addr, op.t_end, 0, $sformatf(
                  "round %0d: line with the write at byte %0d and the value it replaced at byte %0d",
                  round,
                  first,
                  last
                  ));
      model_probe(env, line, earlier, '1, op.t_addr, op.t_end, 1, $sformatf(
                  "round %0d: line from before the write", round));

      agent.hold_b = 0;
      env.wait_op(write);
      expect_resp(env, write, AxiRespOkay, "write with its B held");
      model_single_value(env, line, $sformatf("round %0d", round));
    end
    env.finish();
  endtask

  // ===========================================================================
  // Atomic result read before the B
  // ===========================================================================
  // Port 0 runs an atomic on line A, held M, and holds its B channel, and in
  // odd rounds its R channel too, with the old value left to R. Once a
  // response is offered the atomic was performed, so a read of port 1 sees
  // its result before the B, and in odd rounds before the R.
  static task automatic t_model_atomic_early(tb_env env);
    logic [5:0] atops[ModelRounds] = '{6'b010000, 6'b100010, AtopSwap, AtopCompare};
    int         sizes[ModelRounds] = '{3, 2, 3, 4};
    start_up(env);
    for (int round = 0; round < ModelRounds; round++) begin
      line_addr_t line = line_at(env, round, 44 + round, 3540);
      eng_agent   agent = env.port_agent(0);
      logic [PaddrWidth-1:0] addr = paddr_of(line) + PaddrWidth'(ModelAtomicByte);
      logic [127:0] operand = {tb_rand::next(), tb_rand::next()};
      line_t      earlier;
      line_t      seen;
      eng_op      atomic;
      eng_op      op;

      env.write_bytes(1, line, tb_rand::line(), '1, 1, op);
      env.wait_quiet();
      void'(env.model.current(line, earlier));
      // compare equal, so the swap is written
      if (atops[round] == AtopCompare)
        for (int k = 0; k < (1 << sizes[round]) / 2; k++)
        operand[k*8+:8] = earlier[(ModelAtomicByte+k)*8+:8];

      agent.hold_b = 1;
      agent.hold_r = (round % 2 == 1);
      atomic = agent.atomic(addr, atops[round], sizes[round], operand,
                            {tb_rand::next(), tb_rand::next()}, axi_id_t'(ModelEarlyId + round));
      atomic.amo_free = agent.hold_r;
      agent.push(atomic);
      model_wait_offer(env, 0, atomic.need_r, atomic.name());
      env.read_line(1, line, 1, op);
      seen = {op.rdata[1], op.rdata[0]};
      if (!bytes_match(seen, amo_result(atomic, earlier), atomic.amo_bytes()))
        env.model.error($sformatf(
                        "round %0d: port 1 did not read the result of %s", round, atomic.name()));

      agent.hold_r = 0;
      agent.hold_b = 0;
      env.wait_op(atomic);
      expect_resp(env, atomic, AxiRespOkay, "atomic with its responses held");
      model_single_value(env, line, $sformatf("round %0d", round));
    end
    env.finish();
  endtask

  // ===========================================================================
  // Write left open by a dropped line
  // ===========================================================================
  // As in the lost write above, port 0 writes line A while an older write of
  // its ID waits, but nothing reads it before the DirtyEvict of A is answered
  // GO-Err, so after its B the write may have left with the dropped data or
  // have been performed on the line fetched again. One byte of the write then
  // decides, read alone or as the old value of an atomic with R, and the
  // decision holds for every other byte of the write.
  static task automatic t_model_open_write_decided(tb_env env);
    model_setup(env);
    for (int round = 0; round < ModelRounds; round++) begin
      line_addr_t line      = line_at(env, round, 52 + round, 3550);
      line_addr_t neighbour = line_at(env, round, 52 + round, 3551);
      line_addr_t slow      = line_at(env, (round + 1) % 4, 52 + round, 3552);
      logic [PaddrWidth-1:0] addr = paddr_of(line) + PaddrWidth'(ModelDecideByte);
      bit         by_atomic = (round == 1 || round == 2);
      line_t      held_data = tb_rand::line();
      axi_id_t    held_id   = axi_id_t'(ModelHeldId + 2 * round);
      line_t      value;
      line_t      offered = '0;
      logic [7:0] shown;
      bit         kept;
      int         other = -1;
      eng_op      first;
      eng_op      held;
      eng_op      op;
      pin_req     evict;

      env.write_bytes(1, line, tb_rand::line(), '1, 1, op);
      env.wait_quiet();
      model_hold_id(env, slow, held_id, first);
      held = env.port_agent(0).write_bytes(line, held_data, ModelHeldMask, 1, held_id);
      env.port_agent(0).push(held);
      while (held.beats_sent < int'(held.beats())) env.wait_cycles(1);
      env.wait_cycles(ModelSettleCycles);

      model_drop_line(env, round, line, neighbour, env.cycle, evict);
      model_fetch_again(env, round, line, evict);
      env.wait_op(first);
      env.wait_op(held);
      expect_resp(env, held, AxiRespOkay, "write open at the drop");
      if (env.model.current(line, value, ModelHeldMask))
        env.model.error($sformatf("round %0d: the write was decided before any read", round));

      // One byte decides
      if (by_atomic) begin
        op = env.port_agent(1).atomic(addr, 6'b100000, ModelDecideSize, 128'd1, '0,
                                      axi_id_t'(ModelEarlyId + 8 + round));
        run_op(env, 1, op);
      end else begin
        op = env.port_agent(1).make(0, addr, 0, 0, AxiBurstIncr, 4'b1111, axi_id_t'(16));
        run_op(env, 1, op);
      end
      expect_resp(env, op, AxiRespOkay, "access that decides the write");
      shown = op.rdata[0][ModelDecideByte*8+:8];
      kept  = (shown === held_data[ModelDecideByte*8+:8]);

      // The other value must now be refused at every other byte of the write
      for (int b = ModelDecideByte + (1 << ModelDecideSize); b < LineBytesTb && other < 0; b++)
      if (ModelHeldMask[b] && model_host_byte(env, line, b, evict) !== held_data[b*8+:8]) other = b;
      if (other < 0) begin
        env.model.error($sformatf("round %0d: no byte where the write and the host differ", round));
      end else begin
        offered[other*8+:8] = kept ? model_host_byte(env, line, other, evict) :
            held_data[other*8+:8];
        model_probe(env, line, offered, mask_t'(1) << other, env.cycle, env.cycle, 0, $sformatf(
                    "round %0d: byte %0d of the write %s after byte %0d showed it %s",
                    round,
                    other,
                    kept ? "missing" : "present",
                    ModelDecideByte,
                    kept ? "present" : "missing"
                    ));
      end
      model_single_value(env, line, $sformatf("round %0d", round));
    end
    env.set_way_mask(part_of(env, 1), 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Oldest line owed on R
  // ===========================================================================
  static function automatic void model_owed(tb_env env, line_addr_t line, bit expected, string why);
    bit seen = env.model.curr_owed_first(line);
    if (seen != expected)
      env.model.error(
          $sformatf(
          "%s: the model %s a RdCurr of line 0x%0h", why, seen ? "accepts" : "refuses", line));
  endfunction

  static task automatic model_wait_addr(tb_env env, eng_op op);
    while (op.t_addr == 0) env.wait_cycles(1);
  endtask

  // Port 0 holds R over reads A, D (two lines, the first held at the host
  // behind a slow snoop) and B, in AR order. Only A, whose first beat R
  // shows, may leave as RdCurr, and once A is done the first line of D, but
  // neither its second line nor B. Port 1 holds R over a one-beat read G,
  // whose beat then needs no slot, so its next read J may leave as RdCurr.
  // Port 1's atomic load E, held at the host, comes before its read F, so F
  // may not leave as RdCurr while E waits, and E may take a kept way.
  static task automatic t_model_owed_first(tb_env env);
    line_addr_t a = line_at(env, 0, 20, 3600);
    line_addr_t b = line_at(env, 1, 21, 3601);
    line_addr_t c = line_at(env, 2, 22, 3602);
    line_addr_t e = line_at(env, 3, 23, 3603);
    line_addr_t f = line_at(env, 0, 24, 3604);
    line_addr_t g = line_at(env, 1, 25, 3605);
    line_addr_t j = line_at(env, 2, 26, 3606);
    eng_agent   first = env.port_agent(0);
    eng_agent   second = env.port_agent(1);
    host_txn    slow;
    eng_op      op_a;
    eng_op      op_b;
    eng_op      op_d;
    eng_op      op_e;
    eng_op      op_f;
    eng_op      op_g;
    eng_op      op_j;
    start_up(env);

    // Three reads under a held R
    slow = env.host.snoop(c, SnpInv);
    slow.snoop_delay = ModelSlowCycles;
    first.hold_r = 1;
    op_a = first.read_line(a, 1, axi_id_t'(ModelHeldId));
    op_d = first.make(0, paddr_of(c), 3, 5, AxiBurstIncr, 4'b1111, axi_id_t'(ModelLaterId));
    op_b = first.read_line(b, 1, axi_id_t'(ModelWholeId));
    first.push(op_a);
    model_wait_addr(env, op_a);
    first.push(op_d);
    model_wait_addr(env, op_d);
    first.push(op_b);
    model_wait_addr(env, op_b);
    env.wait_cycles(ModelFillCycles);
    model_owed(env, a, 1, "A, the oldest read of port 0");
    model_owed(env, c, 0, "first line of D, behind A");
    model_owed(env, c + 1, 0, "second line of D, behind A");
    model_owed(env, b, 0, "B, behind A and D");

    // A done, D waiting for its first line
    first.hold_r = 0;
    env.wait_op(op_a);
    env.wait_cycles(2);
    if (op_d.rdata.size() != 0) begin
      env.model.error("D answered before the snoop that holds its first line");
    end else begin
      model_owed(env, c, 1, "first line of D, after A");
      model_owed(env, c + 1, 0, "second line of D, before the first has left R");
    end
    env.wait_op(op_d, 4 * ModelSlowCycles);
    env.wait_op(op_b);

    // A one-beat read whose beat R shows holds no slot
    slow = env.host.snoop(j, SnpInv);
    slow.snoop_delay = ModelSlowCycles;
    second.hold_r = 1;
    op_g = second.make(0, paddr_of(g), 0, 4, AxiBurstIncr, 4'b1111, axi_id_t'(ModelHeldId));
    second.push(op_g);
    while (!second.vif.rvalid) env.wait_cycles(1);
    op_j = second.read_line(j, 1, axi_id_t'(ModelLaterId));
    second.push(op_j);
    model_wait_addr(env, op_j);
    env.wait_cycles(2);
    model_owed(env, j, 1, "J, behind a one-beat read whose beat R shows");
    second.hold_r = 0;
    env.wait_op(op_g);
    env.wait_op(op_j, 4 * ModelSlowCycles);

    // An atomic that returns data ahead of a read
    slow = env.host.snoop(e, SnpInv);
    slow.snoop_delay = ModelSlowCycles;
    op_e = second.atomic(paddr_of(e), 6'b100000, 2, 128'd1, '0, axi_id_t'(ModelAtomicId));
    second.push(op_e);
    while (op_e.t_addr == 0 || op_e.beats_sent == 0) env.wait_cycles(1);
    env.wait_cycles(1);
    op_f = second.read_line(f, 1, axi_id_t'(ModelEarlyId));
    second.push(op_f);
    model_wait_addr(env, op_f);
    env.wait_cycles(ModelFillCycles);
    if (op_e.done) begin
      env.model.error("E answered before the snoop that holds its line");
    end else begin
      model_owed(env, f, 0, "F, behind the atomic E");
      if (!env.model.atomic_owed_first(e))
        env.model.error("E, the oldest line of port 1: the model refuses it a kept way");
    end
    env.wait_op(op_e, 4 * ModelSlowCycles);
    env.wait_op(op_f);
    env.finish();
  endtask

  // ===========================================================================
  // Second requests of a filled line
  // ===========================================================================
  static function automatic void model_cause(tb_env env, pin_req earlier, int port,
                                             refetch_e expected, string why);
    pin_req   again = new();
    refetch_e seen;
    again.req       = earlier.req;
    again.time_sent = env.model.now;
    seen            = env.model.refetch_cause(earlier, again, port, 0);
    if (seen != expected)
      env.model.error($sformatf(
                      "%s: the model gives a second request of line 0x%0h the cause %s, expected %s",
                      why,
                      earlier.req.addr,
                      seen.name(),
                      expected.name()
                      ));
  endfunction

  static function automatic void model_bytes(tb_env env, d2h_req_opcode_e opcode, line_t data,
                                             mask_t mask, line_t pulled, mask_t byte_en, bit legal,
                                             string why);
    pin_req w = new();
    bit     seen;
    w.req.addr   = '0;
    w.req.opcode = opcode;
    w.for_alloc  = 1;
    w.write_mask.push_back(mask);
    w.write_data.push_back(data);
    seen = env.model.carries_write(w, pulled, byte_en);
    if (seen != legal)
      env.model.error($sformatf("%s: the model %s it", why, seen ? "accepts" : "refuses"));
  endfunction

  // Port 0 holds R over read H, whose data R shows, and then over read K. A
  // second request of K's line has no cause 500 cycles after K's fill, a held
  // R of port 0 once R has been valid without a handshake for 1,024 cycles,
  // but none for port 1, whose R is ready, until a snoop takes the line
  // (SnpInv, not SnpData). An atomic of port 1 in the set may then take a
  // line kept for port 1, whose oldest line is the atomic itself, but not one
  // kept for port 0, whose oldest line H shows its data. A write sent without
  // allocation must carry exactly the bytes of an engine write of its line,
  // and a full line leaves as ItoMWr, not WrInv.
  static task automatic t_model_refetch(tb_env env);
    line_addr_t g = line_at(env, 2, 31, 3612);
    line_addr_t k = line_at(env, 1, 30, 3610);
    line_addr_t e = line_at(env, 1, 30, 3611);
    eng_agent   first = env.port_agent(0);
    line_t      data = tb_rand::line();
    line_t      changed = data ^ (line_t'(1) << (8 * 5));
    host_txn    snoop;
    pin_req     fill;
    pin_req     own;
    eng_op      head;
    eng_op      op;
    eng_op      atomic;
    start_up(env);

    // Held R over the data of H, then K filled
    first.hold_r = 1;
    head = first.read_line(g, 1, axi_id_t'(ModelHeldId));
    first.push(head);
    while (!first.vif.rvalid) env.wait_cycles(1);
    op = first.read_line(k, 1, axi_id_t'(ModelLaterId));
    first.push(op);
    wait_go(env, k, D2hRdShared, env.cycle, fill);
    while (!fill.data_seen) env.wait_cycles(1);
    if (fill.go_state != GoS)
      env.model.tb_error($sformatf("RdShared of line 0x%0h answered GO-%s", k, fill.go_state.name()
                         ));
    while (env.cycle < fill.time_done + longint'(ModelQuietHold)) env.wait_cycles(1);
    model_cause(env, fill, 0, RefetchNone, "R of port 0 held for less than 1,024 cycles");
    while (env.cycle < fill.time_done + longint'(ModelLongHold)) env.wait_cycles(1);
    model_cause(env, fill, 0, RefetchHeld, "R of port 0 held for 1,024 cycles");
    model_cause(env, fill, 1, RefetchNone, "R of port 1 ready");
    snoop = env.host.snoop(k, SnpData);
    env.wait_txn(snoop);
    model_cause(env, fill, 1, RefetchNone, "SnpData that left the line S");
    snoop = env.host.snoop(k, SnpInv);
    env.wait_txn(snoop);
    model_cause(env, fill, 1, RefetchSnoop, "SnpInv that took the line");

    // An atomic of port 1 in the set, its port's oldest line
    atomic =
        env.port_agent(1).atomic(paddr_of(e), 6'b100000, 2, 128'd1, '0, axi_id_t'(ModelAtomicId));
    env.port_agent(1).push(atomic);
    wait_request(env, e, D2hRdOwn, own);
    if (!own.owed_first)
      env.model.error("RdOwn of port 1's only atomic not taken as its oldest line");
    if (env.model.taken_by_atomic(k, fill.time_done, env.model.now + 1, 0))
      env.model.error(
          "the atomic may take a line kept for port 0, whose oldest line shows its data");
    if (!env.model.taken_by_atomic(k, fill.time_done, env.model.now + 1, 1))
      env.model.error("the atomic may not take a line kept for port 1, whose oldest line waits");
    env.wait_op(atomic);
    first.hold_r = 0;
    env.wait_op(head);
    env.wait_op(op);

    // Bytes of a write sent without allocation
    model_bytes(env, D2hWrInv, data, ModelPartialMask, data, ModelPartialMask, 1,
                "WrInv with the bytes of the write");
    model_bytes(env, D2hWrInv, data, ModelPartialMask, changed, ModelPartialMask, 0,
                "WrInv with one byte changed");
    model_bytes(env, D2hWrInv, data, ModelPartialMask, data, ModelPartialMask | 64'h1, 0,
                "WrInv with one byte more");
    model_bytes(env, D2hWrInv, data, '1, data, '1, 0, "WrInv of a full line");
    model_bytes(env, D2hItoMWr, data, '1, data, '1, 1, "ItoMWr of a full line");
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
      "model_whole_write":             t_model_whole_write(env);
      "model_atomic_early":            t_model_atomic_early(env);
      "model_open_write_decided":      t_model_open_write_decided(env);
      "model_owed_first":              t_model_owed_first(env);
      "model_refetch":                 t_model_refetch(env);
      default:                         found = 0;
    endcase
  endtask
