// -----------------------------------------------------------------------------
// tests_evict.svh : top-level tests of eviction, pull and snoop data
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Figures of the specification
  // ===========================================================================
  localparam int SpecSnoopQueue = 16;
  localparam int SpecEvictEntries = 16;
  localparam int SpecPullSlots = 32;
  localparam longint SpecSnoopBound = 40;
  localparam real SpecWritebackRate = 0.11;
  localparam real SpecPullRate = 0.22;
  localparam real RateTolerance = 0.10;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  static function automatic int trackers_live(tb_env env);
    int n = 0;
    foreach (env.model.reqs[c]) begin
      cqid_fields_t id = c;
      if (id.kind == CqidTracker && env.model.reqs[c].req.opcode != D2hCacheFlushed) n++;
    end
    return n;
  endfunction

  static function automatic bit is_pull_write(d2h_req_opcode_e op);
    return op inside {D2hItoMWr, D2hWrCur, D2hWrInv};
  endfunction

  // Requests of one kind finished at the pins in [from, to)
  static function automatic int retired_in(tb_env env, bit evictions, longint from, longint to);
    int n = 0;
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      bit     kind = evictions ? r.req.opcode == D2hDirtyEvict : is_pull_write(r.req.opcode);
      if (kind && r.time_done >= from && r.time_done < to) n++;
    end
    return n;
  endfunction

  // Mean hold of one kind at the pins, and mean gap from a free to the reuse of its cqid
  static function automatic void hold_times(tb_env env, bit evictions, longint from, longint to,
                                            output real hold, output real reuse);
    longint freed[cqid_t];
    longint hold_sum = 0;
    longint reuse_sum = 0;
    int     holds = 0;
    int     reuses = 0;
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (!(evictions ? r.req.opcode == D2hDirtyEvict : is_pull_write(r.req.opcode))) continue;
      if (r.time_sent >= from && r.time_sent < to && freed.exists(r.req.cqid)) begin
        reuse_sum += r.time_sent - freed[r.req.cqid];
        reuses++;
      end
      if (r.time_done >= 0) freed[r.req.cqid] = r.time_done;
      if (r.time_done >= from && r.time_done < to) begin
        hold_sum += r.time_done - r.time_sent;
        holds++;
      end
    end
    hold  = holds > 0 ? real'(hold_sum) / real'(holds) : 0.0;
    reuse = reuses > 0 ? real'(reuse_sum) / real'(reuses) : 0.0;
  endfunction

  // Most requests of one kind live at the pins at once
  static function automatic int peak_live(tb_env env, bit evictions);
    pin_req list[$];
    int     peak = 0;
    foreach (env.model.req_history[i]) begin
      pin_req r = env.model.req_history[i];
      if (evictions ? r.req.opcode inside {D2hDirtyEvict, D2hCleanEvict} : is_pull_write(
              r.req.opcode
          ))
        list.push_back(r);
    end
    foreach (list[i]) begin
      int live = 0;
      foreach (list[j])
      if (list[j].time_sent <= list[i].time_sent &&
            (list[j].time_done < 0 || list[j].time_done > list[i].time_sent))
        live++;
      if (live > peak) peak = live;
    end
    return peak;
  endfunction

  // Full-line writes to distinct lines on every port for a number of cycles
  static task automatic stream_writes(tb_env env, bit alloc, int cycles, ref line_addr_t next[8]);
    repeat (cycles) begin
      foreach (env.ports[p]) begin
        if (env.ports[p].writes_open() < int'(env.cfg.max_writes)) begin
          env.ports[p].push(
              env.ports[p].write_line(
              next[p], alloc, axi_id_t'(env.ports[p].id_base + int'(tb_rand::below(4)))));
          next[p]++;
        end
      end
      env.wait_cycles(1);
    end
  endtask

  static task automatic check_rate(tb_env env, string what, bit evictions, longint from, longint to,
                                   real limit, int peak_limit);
    real rate = real'(retired_in(env, evictions, from, to)) / real'(to - from);
    real low  = limit * (1.0 - RateTolerance);
    real high = limit * (1.0 + RateTolerance);
    int  peak = peak_live(env, evictions);
    real hold;
    real reuse;
    hold_times(env, evictions, from, to, hold, reuse);
    $display("%s rate: %0.3f lines per cycle", what, rate);
    $display(
        "%s: cycles %0d to %0d, limit %0.2f, accepted %0.3f to %0.3f, at most %0d of %0d live at once",
        what, from, to, limit, low, high, peak, peak_limit);
    $display("%s: each held %0.1f cycles from request to pull data on average", what, hold);
    if (evictions)
      $display("%s: an entry is reused %0.1f cycles after its pull data on average", what, reuse);
    env.measure({what, "_rate"}, rate);
    if (peak > peak_limit)
      env.model.error(
          $sformatf(
          "%s: %0d requests live at once, more than the %0d the block holds", what, peak, peak_limit
          ));
    env.finish(rate >= low && rate <= high, $sformatf(
               "%s rate %0.3f lines per cycle, outside %0.3f to %0.3f", what, rate, low, high));
  endtask

  // ===========================================================================
  // Snoop data queue
  // ===========================================================================
  static task automatic t_snoop_data_full(tb_env env);
    int         snoop_count = 24;
    line_addr_t owned[$];
    line_addr_t clean[$];
    line_t      written[$];
    mask_t      masks[$];
    host_txn    snoops[$];
    eng_op      ops[$];
    longint     sent_before;
    longint     credits_before;

    // no D2H Data credit from reset on
    env.host.hold_credit[2]      = 1;
    env.host.check_snoop_credits = 1;
    start_up(env);

    // modified lines, and clean lines for hits
    for (int i = 0; i < snoop_count; i++) begin
      eng_op op;
      owned.push_back(line_at(env, i % 4, 8 + i / 4, 61));
      written.push_back(tb_rand::line());
      masks.push_back(mask_t'(tb_rand::next()) | 64'h1);
      op = env.port_agent(i).write_bytes(owned[i], written[i], masks[i], 1,
                                         axi_id_t'(env.port_agent(i).id_base + 2));
      env.port_agent(i).push(op);
      ops.push_back(op);
    end
    for (int i = 0; i < 8; i++) begin
      eng_op op;
      clean.push_back(line_at(env, i % 4, 20 + i / 4, 61));
      op = env.port_agent(i).read_line(clean[i], 1, axi_id_t'(env.port_agent(i).id_base + 3));
      env.port_agent(i).push(op);
      ops.push_back(op);
    end
    foreach (ops[i]) env.wait_op(ops[i]);
    env.wait_cycles(20);

    // snoop burst with D2H Data withheld
    sent_before    = env.host.snoops_sent;
    credits_before = env.host.credits_in[0];
    foreach (owned[i]) snoops.push_back(env.host.snoop(owned[i], (i % 2 == 0) ? SnpData : SnpInv));
    env.wait_cycles(400);

    // hits go on while the snoop data waits
    foreach (clean[i]) begin
      eng_op  op;
      longint start = env.cycle;
      env.read_line(i, clean[i], 1, op);
      if (env.cycle - start > 100)
        env.model.error($sformatf(
                        "read hit on line 0x%0h took %0d cycles while the snoop queue was full",
                        clean[i],
                        env.cycle - start
                        ));
    end
    env.wait_cycles(1000);

    $display(
        "snoop data full: %0d snoops accepted, %0d H2D Req credits returned, %0d answered with data waiting",
        env.host.snoops_sent - sent_before, env.host.credits_in[0] - credits_before,
        env.host.fwd_waiting);
    if (env.host.snoops_sent - sent_before != longint'(SpecSnoopQueue))
      env.model.error($sformatf(
                      "%0d snoops accepted while D2H Data credits were withheld, expected %0d",
                      env.host.snoops_sent - sent_before,
                      SpecSnoopQueue
                      ));
    if (env.host.credits_in[0] != credits_before)
      env.model.error($sformatf(
                      "%0d H2D Req credits returned while the snoop data could not leave",
                      env.host.credits_in[0] - credits_before
                      ));
    if (env.host.cred_req != 0)
      env.model.error(
          $sformatf("host holds %0d H2D Req credits with the snoop queue full", env.host.cred_req));

    // credits back, every snoop answered once with its line
    env.host.hold_credit[2] = 0;
    foreach (snoops[i]) begin
      expect_snoop(env, snoops[i], MesiM, (i % 2 == 0) ? MesiS : MesiI, 1,
                   "snoop to a modified line");
      for (int b = 0; b < LineBytesTb; b++)
      if (masks[i][b] && snoops[i].data.data[b*8+:8] !== written[i][b*8+:8]) begin
        env.model.error($sformatf(
                        "line 0x%0h byte %0d: forwarded %02h, written %02h",
                        owned[i],
                        b,
                        snoops[i].data.data[b*8+:8],
                        written[i][b*8+:8]
                        ));
        break;
      end
    end
    env.wait_cycles(50);
    if (env.host.credits_in[0] != credits_before + longint'(snoop_count))
      env.model.error($sformatf(
                      "%0d H2D Req credits returned for %0d snoops",
                      env.host.credits_in[0] - credits_before,
                      snoop_count
                      ));
    env.measure("snoop_data_full_accepted", real'(SpecSnoopQueue));
    foreach (owned[i]) begin
      eng_op op;
      env.read_line(i + 1, owned[i], 1, op);
    end
    env.finish();
  endtask

  // Trackers full, GO-E for 16 writes with the data held back, and a SnpInv to
  // each line before its data
  static task automatic t_snoop_data_parked(tb_env env);
    int         line_count = 16;
    int         reads_per_port;
    line_addr_t lines[$];
    line_t      written[$];
    mask_t      masks[$];
    eng_op      writes[$];
    host_txn    snoops[$];
    longint     full_before;
    longint     full_after;
    longint     worst = 0;
    longint     worst_data = 0;
    longint     start;
    int         live = 0;

    env.cfg.lat_min       = 20;
    env.cfg.lat_max       = 20;
    env.cfg.order_mode    = 1;
    env.cfg.max_reads     = 32;
    env.cfg.ready_pct     = 100;
    env.cfg.valid_gap_max = 0;
    env.host.hold_own_cycles      = 300;
    env.host.hold_own_data_cycles = 400;
    env.host.hold_shared_cycles   = 2500;
    start_up(env);
    env.read_counter(0, CountFull, full_before);

    // partial writes that miss and wait for GO-E
    for (int i = 0; i < line_count; i++) begin
      eng_op op;
      lines.push_back(line_at(env, i % 4, 40 + i / 4, 62));
      written.push_back(tb_rand::line());
      masks.push_back(mask_t'(tb_rand::next()) | 64'h8000_0000_0000_0001);
      op = env.port_agent(i).write_bytes(lines[i], written[i], masks[i], 1,
                                         axi_id_t'(env.port_agent(i).id_base + 5));
      env.port_agent(i).push(op);
      writes.push_back(op);
    end
    wait_count(env, D2hRdOwn, line_count, 2000);

    // reads the host holds, enough to take every other tracker
    reads_per_port = (int'(env.cfg.num_trackers) + 16) / int'(env.cfg.num_ports) + 1;
    foreach (env.ports[p])
      for (int k = 0; k < reads_per_port; k++) begin
        int index = p * reads_per_port + k;
        env.ports[p].push(env.ports[p].read_line(
                          line_addr_t'(46'h80_0000) + line_addr_t'(index),
                          1,
                          axi_id_t'(env.ports[p].id_base + k % 4)
                          ));
      end
    start = env.cycle;
    while (trackers_live(
        env
    ) < int'(env.cfg.num_trackers) && env.cycle - start < 1000)
      env.wait_cycles(1);

    // every GO-E in, no data yet
    foreach (lines[i]) begin
      pin_req r = last_req(env, lines[i], D2hRdOwn);
      if (r == null) begin
        env.model.error($sformatf("line 0x%0h: no RdOwn sent", lines[i]));
        continue;
      end
      while (r.time_go < 0 && env.cycle - start < 2000) env.wait_cycles(1);
      if (r.time_go < 0 || r.data_seen)
        env.model.error($sformatf(
                        "line 0x%0h: GO-E %0s and data %0s before the snoop",
                        lines[i],
                        r.time_go < 0 ? "missing" : "seen",
                        r.data_seen ? "seen" : "held"
                        ));
    end
    live = trackers_live(env);
    if (live < int'(env.cfg.num_trackers))
      env.model.error(
          $sformatf(
          "only %0d of %0d trackers live when the snoops were sent", live, env.cfg.num_trackers));
    foreach (lines[i]) snoops.push_back(env.host.snoop_now(lines[i], SnpInv));

    // each answer after its data and write, within the bound
    foreach (snoops[i]) begin
      longint data_at;
      longint ref_at;
      env.wait_txn(snoops[i], 4000);
      data_at = env.model.dev[lines[i]].last_fill;
      env.wait_op(writes[i]);
      ref_at = (writes[i].t_end > data_at) ? writes[i].t_end : data_at;
      if (snoops[i].rsp.prior_state != MesiM || snoops[i].rsp.final_state != MesiI || !snoops[i].rsp.fwd_data)
        env.model.error($sformatf(
                        "line 0x%0h: SnpInv answered %s->%s fwd %0b, expected M->I with data",
                        lines[i],
                        mesi_name(
                            snoops[i].rsp.prior_state
                        ),
                        mesi_name(
                            snoops[i].rsp.final_state
                        ),
                        snoops[i].rsp.fwd_data
                        ));
      if (snoops[i].t_rsp <= data_at)
        env.model.error($sformatf(
                        "line 0x%0h: SnpInv answered at %0d, before its data at %0d",
                        lines[i],
                        snoops[i].t_rsp,
                        data_at
                        ));
      for (int b = 0; b < LineBytesTb; b++)
      if (masks[i][b] && snoops[i].data.data[b*8+:8] !== written[i][b*8+:8]) begin
        env.model.error(
            $sformatf("line 0x%0h byte %0d: forwarded data lacks the pending write", lines[i], b));
        break;
      end
      if (snoops[i].t_rsp - ref_at > SpecSnoopBound)
        env.model.error($sformatf(
                        "line 0x%0h: SnpInv sent %0d, data %0d, write done %0d, answered %0d",
                        lines[i],
                        snoops[i].t_snoop,
                        data_at,
                        writes[i].t_end,
                        snoops[i].t_rsp
                        ));
      if (snoops[i].t_rsp - ref_at > worst) worst = snoops[i].t_rsp - ref_at;
      if (snoops[i].t_rsp - data_at > worst_data) worst_data = snoops[i].t_rsp - data_at;
    end
    env.read_counter(0, CountFull, full_after);
    $display(
        "snoop data parked: %0d trackers live, %0d tracker-full cycles, worst answer %0d cycles after data and write, %0d after data",
        live, full_after - full_before, worst, worst_data);
    if (full_after == full_before)
      env.model.error("no tracker-full cycle counted while the trackers were held");
    env.measure("snoop_data_parked", real'(worst));
    env.finish(worst <= SpecSnoopBound, $sformatf(
               "a parked snoop took %0d cycles after its data and write", worst));
  endtask

  // Random traffic with snoop bursts while D2H Data credits are withheld
  static task automatic t_snoop_burst_random(tb_env env);
    line_addr_t  base = line_at(env, 0, 0, 3);
    int unsigned cycles = 20000;
    void'($value$plusargs("CYCLES=%d", cycles));
    env.cfg.go_i_pct         = 3;
    env.cfg.go_err_pct       = 2;
    env.cfg.go_err_own_pct   = 2;
    env.cfg.go_err_wr_pct    = 2;
    env.cfg.go_err_ev_pct    = 1;
    env.cfg.go_m_pct         = 30;
    // few D2H credits, so a withheld window drains them
    env.cfg.d2h_init_credits = 4;
    env.host.check_snoop_credits = 1;
    start_up(env);
    random_traffic(env, base, 12, 1);
    cpu_traffic(env, base, 1);
    env.host.burst_enable = 1;
    env.host.burst_next   = env.cycle + 2000;
    env.watchdog_limit    = longint'(cycles) * 3 + 100000;
    env.wait_cycles(int'(cycles));
    env.host.burst_enable = 0;
    $display(
        "snoop bursts: %0d bursts, at most %0d snoops open and %0d with data waiting, %0d cycles full of waiting data",
        env.host.bursts_sent, env.host.peak_snoops_open, env.host.peak_fwd_waiting,
        env.host.data_full_cycles);
    env.measure("snoop_burst_full_cycles", real'(env.host.data_full_cycles));
    env.finish(env.host.data_full_cycles > 0,
               "the snoop queue never filled with forwarded data waiting");
  endtask

  // ===========================================================================
  // Write-back and write-pull throughput
  // ===========================================================================
  static task automatic t_writeback_rate(tb_env env);
    line_addr_t next[8];
    longint     from;
    longint     window = 8000;
    fixed_host(env);
    env.cfg.split_pull_pct = 0;
    env.cfg.max_writes     = 32;
    start_up(env);
    foreach (next[p])
      next[p] = line_addr_t'(46'h500_0000) + line_addr_t'(p) * line_addr_t'(46'h10_0000);

    // fill the cache with modified lines, then every allocation evicts one
    while (count_of(
        env, D2hDirtyEvict
    ) < 4 * SpecEvictEntries * 4) begin
      stream_writes(env, 1, 100, next);
      if (env.cycle > 30000) begin
        env.model.error(
            $sformatf(
            "only %0d DirtyEvict after %0d cycles", count_of(env, D2hDirtyEvict), env.cycle));
        break;
      end
    end
    from = env.cycle;
    stream_writes(env, 1, int'(window), next);
    env.stop_traffic();
    env.wait_quiet();
    check_rate(env, "writeback", 1, from, from + window, SpecWritebackRate, SpecEvictEntries);
  endtask

  static task automatic t_pull_rate(tb_env env);
    line_addr_t next[8];
    longint     from;
    longint     window = 8000;
    fixed_host(env);
    env.cfg.split_pull_pct = 0;
    env.cfg.max_writes     = 32;
    start_up(env);
    foreach (next[p])
      next[p] = line_addr_t'(46'h600_0000) + line_addr_t'(p) * line_addr_t'(46'h10_0000);

    // non-allocating full-line writes, each held in a pull slot until its pull
    stream_writes(env, 0, 2000, next);
    from = env.cycle;
    stream_writes(env, 0, int'(window), next);
    env.wait_quiet();
    check_rate(env, "pull", 0, from, from + window, SpecPullRate, SpecPullSlots);
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_evict_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "snoop_data_full":    t_snoop_data_full(env);
      "snoop_data_parked":  t_snoop_data_parked(env);
      "snoop_burst_random": t_snoop_burst_random(env);
      "writeback_rate":     t_writeback_rate(env);
      "pull_rate":          t_pull_rate(env);
      default: found = 0;
    endcase
  endtask
