// -----------------------------------------------------------------------------
// tests_bounds.svh : send-back, eviction request and interlock bounds
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Bounds of the specification
  // ===========================================================================
  localparam int BoundInterlockHold = 9;
  localparam int BoundWriteBase = 16;
  localparam longint BoundEvictIdle = 4;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Lookups of one turn, the port weights summed with a weight of 0 as 1
  static function automatic int turn_lookups(logic [7:0] weights[8], int ports);
    int sum = 0;
    for (int p = 0; p < ports; p++) sum += (weights[p] == 8'd0) ? 1 : int'(weights[p]);
    return sum;
  endfunction

  // Interlocked partial write hit, AW to B
  static function automatic int interlock_bound(int writes, int others, int turn);
    return BoundWriteBase + writes * (2 * BoundInterlockHold * others + turn + 2);
  endfunction

  static function automatic bit is_own(d2h_req_opcode_e op);
    return op inside {D2hRdOwn, D2hRdOwnNoData};
  endfunction

  // Ownership requests for a line live at any time in [from, to]
  static function automatic int own_live(tb_env env, line_addr_t line, longint from, longint to,
                                         output int refused);
    int live = 0;
    refused = 0;
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (r.req.addr != line || !is_own(r.req.opcode)) continue;
      if (r.time_sent > to || (r.time_done >= 0 && r.time_done < from)) continue;
      live++;
      if (r.go_seen && r.go_state inside {GoI, GoErr}) refused++;
    end
    return live;
  endfunction

  // Bank and set of a line, as one key
  static function automatic longint set_key(tb_env env, line_addr_t line);
    line_addr_t sets = line_addr_t'(env.cfg.bank_sets * NumBanks);
    return longint'(64'(line % sets));
  endfunction

  // ===========================================================================
  // Merged requests sent back to their ports
  // ===========================================================================
  // Every port writes its own bytes of one line, so all but the first merge
  // into the RdOwn tracker. A third of the rounds get GO-I on half the RdOwn
  // requests, and a third a SnpInv while the group waits. A request can go
  // back only for one of those causes, so the ownership requests it lived
  // through, less the one that served it, are at most the GO-I and GO-Err
  // answers among them and the snoops to the line in its lifetime.
  static task automatic t_bound_merge_backs(tb_env env);
    int rounds = 60;
    int worst = 0;
    int total = 0;
    int groups = 0;
    void'($value$plusargs("ROUNDS=%d", rounds));
    env.cfg.ready_pct = 100;
    start_up(env);

    for (int round = 0; round < rounds; round++) begin
      line_addr_t line = line_at(env, round % 4, round % 32, 1900 + round);
      eng_op      ops[$];
      host_txn    snoops[$];
      env.cfg.go_i_own_pct = (round % 3 == 1) ? 50 : 0;
      foreach (env.ports[p]) begin
        mask_t mask = mask_t'(64'hff) << (8 * (p % 8));
        eng_op op = env.ports[p].write_bytes(line, tb_rand::line(), mask, 1, axi_id_t'(p * 16 + 2));
        env.ports[p].push(op);
        ops.push_back(op);
      end
      if (round % 3 == 2) begin
        env.wait_cycles(int'(tb_rand::range(4, 80)));
        snoops.push_back(env.host.snoop(line, SnpInv));
      end
      foreach (ops[i]) env.wait_op(ops[i]);
      foreach (snoops[i]) env.wait_txn(snoops[i]);
      env.wait_quiet();

      // each write against the causes met in its lifetime
      foreach (ops[i]) begin
        int refused;
        int causes;
        int backs = own_live(env, line, ops[i].t_addr, ops[i].t_end, refused) - 1;
        if (backs < 0) backs = 0;
        causes = refused;
        foreach (snoops[k])
        if (snoops[k].t_snoop >= ops[i].t_addr && snoops[k].t_snoop <= ops[i].t_end) causes++;
        if (backs > causes)
          env.model.error($sformatf(
                          "%s: lived through %0d RdOwn requests with %0d GO-I, GO-Err or snoops",
                          ops[i].name(),
                          backs + 1,
                          causes
                          ));
        if (backs > worst) worst = backs;
        total += backs;
      end
      groups++;
    end
    $display(
        "MERGE BACKS: %0d rounds, %0d sent back in all, at most %0d for one request, %0d merges",
        groups, total, worst, env.model.merges);
    env.measure("bound_merge_backs", real'(worst));
    if (env.model.merges == 0) env.model.error("no request merged");
    env.finish();
  endtask

  // ===========================================================================
  // Eviction request after its allocation
  // ===========================================================================
  // Partition 0 allocates in one way only, and each port writes parts of lines
  // of its own set, so every miss evicts the set's previous line as M. The
  // miss's own request leaves no earlier than its allocation, so the cycles
  // from it to the eviction request in which the block held a D2H Req credit
  // and sent nothing must stay within the bound. D2H Req and D2H Data credits
  // are withheld in turns.
  static task automatic t_bound_evict_request(tb_env env);
    int unsigned cycles = 30000;
    line_addr_t  next[8];
    pin_req      last[longint];
    pin_req      victim_req[line_addr_t];
    bit          evicted[line_addr_t];
    longint      worst_idle = 0;
    longint      worst_lag = 0;
    int          worst_ahead = 0;
    int          pairs = 0;
    int          over = 0;
    string       first_over = "";
    void'($value$plusargs("CYCLES=%d", cycles));
    env.cfg.max_writes = 4;
    start_up(env);
    for (int p = 0; p < int'(env.cfg.num_ports); p++) env.set_port_part(p, 0);
    env.set_way_mask(0, 8'h01);

    for (int unsigned c = 0; c < cycles; c++) begin
      // credits withheld for a while every 2,000 cycles, Req and Data in turn
      if (c % 2000 == 1000) env.host.hold_credit[(c/2000)%2==0?0 : 2] = 1;
      if (c % 2000 == 1300) begin
        env.host.hold_credit[0] = 0;
        env.host.hold_credit[2] = 0;
      end
      foreach (env.ports[p]) begin
        if (env.ports[p].writes_open() < int'(env.cfg.max_writes) && tb_rand::chance(30)) begin
          line_addr_t line = line_at(env, p % 4, 40 + p / 4, 2100 + int'(next[p]));
          mask_t      mask = mask_t'(tb_rand::next()) | 64'h1;
          env.ports[p].push(
              env.ports[p].write_bytes(
              line, tb_rand::line(), mask, 1, axi_id_t'(p * 16 + int'(tb_rand::below(4)))));
          if (tb_rand::chance(50)) next[p]++;
        end
      end
      env.wait_cycles(1);
    end
    env.stop_traffic();
    env.host.hold_credit[0] = 0;
    env.host.hold_credit[2] = 0;
    env.wait_quiet();

    // pair each eviction with the next request of its set after the victim's own
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      longint key = set_key(env, r.req.addr);
      if (r.req.opcode inside {D2hDirtyEvict, D2hCleanEvict}) begin
        pin_req alloc;
        longint idle;
        longint lag;
        int     ahead = 0;
        // An eviction can leave ahead of the request whose allocation caused it.
        // It then has no request to pair with, and that request is not paired with
        // a later eviction of the same line.
        evicted[r.req.addr] = 1'b1;
        if (!victim_req.exists(r.req.addr)) continue;
        alloc = victim_req[r.req.addr];
        victim_req.delete(r.req.addr);
        lag   = r.time_sent - alloc.time_sent;
        idle  = r.credit_idle - alloc.credit_idle;
        for (int k = i - 1; k >= 0 && env.model.req_history[k].time_sent > alloc.time_sent; k--)
        ahead++;
        pairs++;
        if (lag > worst_lag) worst_lag = lag;
        if (ahead > worst_ahead) worst_ahead = ahead;
        if (lag > 0 && idle > worst_idle) worst_idle = idle;
        if (lag > 0 && idle > BoundEvictIdle) begin
          if (over == 0)
            first_over = $sformatf(
                "%s of line 0x%0h at %0d: %0d cycles after the miss of line 0x%0h, %0d %s",
                r.req.opcode.name(),
                r.req.addr,
                r.time_sent,
                lag,
                alloc.req.addr,
                idle,
                "of them with a D2H Req credit unused"
            );
          over++;
        end
        continue;
      end
      if (r.req.opcode == D2hCacheFlushed) continue;
      // this request allocates the way of its set, so it evicts the line the set held
      if (last.exists(key)) begin
        line_addr_t held = last[key].req.addr;
        if (held != r.req.addr && !evicted.exists(held)) victim_req[held] = r;
      end
      evicted.delete(r.req.addr);
      last[key] = r;
    end
    $display(
        "EVICT: %0d evictions paired, at most %0d cycles after the miss request, %0d requests between, %0d %s",
        pairs, worst_lag, worst_ahead, worst_idle, "cycles with a credit unused");
    env.measure("bound_evict_request", real'(worst_idle));
    if (pairs == 0) env.model.error("no eviction paired with its allocation");
    if (over > 0)
      env.model.error($sformatf("%0d evictions above the bound, first %s", over, first_over));
    env.finish();
  endtask

  // ===========================================================================
  // Miss and eviction on a single D2H Req credit
  // ===========================================================================
  // The host hands out one credit on each D2H channel and returns it as each
  // message arrives, so the block always holds one credit or none. A write
  // miss and the eviction it causes must each leave on that credit. A credit
  // returned before the block's first H2D credit return is lost, so the
  // credits are held back until start-up is over.
  static task automatic t_bound_evict_one_credit(tb_env env);
    line_addr_t first = line_at(env, 1, 44, 2300);
    line_addr_t second = line_at(env, 1, 44, 2301);
    bit         evicted = 0;
    eng_op      op;
    env.cfg.d2h_init_credits = 1;
    for (int c = 0; c < 3; c++) env.host.hold_credit[c] = 1;
    start_up(env);
    for (int c = 0; c < 3; c++) env.host.hold_credit[c] = 0;
    env.set_way_mask(0, 8'h01);
    env.write_bytes(0, first, tb_rand::line(), 64'hff, 1, op);
    env.write_bytes(0, second, tb_rand::line(), 64'hff, 1, op);

    // the first line leaves as the victim of the second
    for (int c = 0; c < 2000 && !evicted; c++) begin
      foreach (env.model.req_history[i])
      if (env.model.req_history[i].req.addr == first &&
            env.model.req_history[i].req.opcode == D2hDirtyEvict)
        evicted = 1;
      env.wait_cycles(1);
    end
    if (!evicted)
      env.model.error($sformatf("no DirtyEvict of line 0x%0h within 2000 cycles", first));
    env.finish();
  endtask

  // ===========================================================================
  // Latency of ports held by the same-line interlock
  // ===========================================================================
  // The deficit_reload setup: ports 0 and 1 at weight 4 write parts of the same
  // two lines, and ports 2 to 7 at weight 1 flood the bank with read hits in the
  // other way group. With one other port on each line, each write a port has
  // outstanding waits at most two interlock holds and one turn of the port
  // weights, plus the request stage.
  static task automatic t_bound_interlock(tb_env env);
    logic [7:0] weights[8] = '{8'd4, 8'd4, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1};
    line_addr_t pair = line_at(env, 0, 8, 122);
    line_addr_t reads = line_at(env, 0, 16, 123);
    longint     lat[$];
    longint     worst = 0;
    int         bound;
    real        p99;
    if (!eight_ports(env, "bound_interlock")) env.finish(0, "built with fewer than eight ports");
    env.cfg.valid_gap_max = 0;
    env.cfg.ready_pct     = 100;
    env.cfg.max_reads     = 8;
    env.cfg.max_writes    = 8;
    bound = interlock_bound(int'(env.cfg.max_writes), 1, turn_lookups(weights, 8));
    start_up(env);
    env.set_port_part(0, part_of(env, 1));
    env.set_port_part(1, part_of(env, 1));
    for (int p = 2; p < 8; p++) env.set_port_part(p, part_of(env, 2));
    env.set_way_mask(part_of(env, 1), 8'h0f);
    env.set_way_mask(part_of(env, 2), 8'hf0);
    env.set_weights(weights);
    for (int i = 0; i < 2; i++) begin
      eng_op op;
      env.write_bytes(0, pair + line_addr_t'(i * NumBanks), tb_rand::line(), '1, 1, op);
    end
    for (int i = 0; i < 16; i++) begin
      eng_op op;
      env.read_line(2, reads + line_addr_t'(i * NumBanks), 1, op);
    end

    // the pair beside the read flood
    for (int p = 0; p < 2; p++) set_gen(env, p, 4, pair, 2, NumBanks);
    for (int p = 2; p < 8; p++) set_gen(env, p, 3, reads, 16, NumBanks);
    env.wait_cycles(1000);
    for (int p = 0; p < 2; p++) begin
      env.ports[p].latency.delete();
      env.ports[p].keep_latency = 1;
    end
    env.wait_cycles(20000);
    for (int p = 0; p < 2; p++) begin
      env.ports[p].keep_latency = 0;
      foreach (env.ports[p].latency[i]) begin
        lat.push_back(env.ports[p].latency[i]);
        if (env.ports[p].latency[i] > worst) worst = env.ports[p].latency[i];
      end
    end
    p99 = percentile(lat, 99);
    $display("INTERLOCK: %0d writes, p99 %0.1f, worst %0d cycles, bound %0d", lat.size(), p99,
             worst, bound);
    env.measure("bound_interlock", real'(worst));
    if (lat.size() == 0) env.model.error("no write completed on the interlocked ports");
    env.finish(worst <= longint'(bound), $sformatf(
               "an interlocked write took %0d cycles, above %0d", worst, bound));
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_bounds_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "bound_merge_backs":      t_bound_merge_backs(env);
      "bound_evict_request":    t_bound_evict_request(env);
      "bound_evict_one_credit": t_bound_evict_one_credit(env);
      "bound_interlock":        t_bound_interlock(env);
      default:                  found = 0;
    endcase
  endtask
