// -----------------------------------------------------------------------------
// tb_env.svh : environment, cycle loop, reset, watchdog and reports
// -----------------------------------------------------------------------------
// One bit of a stored code word, by RAM bank, way group and row
typedef struct {
  int bank;
  int group;
  int row;
  int position;
} ram_flip_t;

class tb_env;
  tb_cfg             cfg;
  dh_ref_model       model;
  eng_agent          ports[$];
  host_agent         host;
  apb_agent          apb;
  virtual tb_host_if hvif;
  string             test_name;

  longint            cycle;
  int                reset_left;
  bit                in_reset;
  eng_op             after_reset[$];
  longint            watchdog_limit;
  longint            hang_limit;
  int                half_period;

  // data RAM flips, applied by the testbench top through the RAM model
  ram_flip_t         ram_flips[$];
  bit                backdoor_built;

  function new(tb_cfg cfg, virtual tb_host_if hvif, virtual tb_apb_if avif, int half_period);
    this.cfg         = cfg;
    this.hvif        = hvif;
    this.half_period = half_period;
    model            = new(cfg);
    host             = new(hvif, cfg, model);
    host.trace       = $test$plusargs("TRACE");
    model.trace      = $test$plusargs("TRACE");
    apb              = new(avif, half_period);
    watchdog_limit   = 400000;
    hang_limit       = 20000;
    functional_cover.attach(cfg, model);
  endfunction

  function void add_port(int port, virtual tb_eng_if vif);
    eng_agent agent = new(port, vif, cfg, model);
    agent.trace = $test$plusargs("TRACE");
    ports.push_back(agent);
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  task run();
    forever begin
      @(negedge hvif.clk);
      model.now = cycle;
      if (model.noalloc_window) model.noalloc_seen = cycle;
      if (cycle % PrunePeriod == 0) model.prune();
      if (reset_left > 0) begin
        hvif.rst_n = 1'b0;
        in_reset   = 1;
        reset_left--;
        foreach (ports[p]) ports[p].reset();
        host.reset();
        apb.reset();
      end else begin
        hvif.rst_n = 1'b1;
        if (in_reset) begin
          in_reset = 0;
          foreach (after_reset[i]) begin
            after_reset[i].delay = 0;
            ports[after_reset[i].port].push(after_reset[i]);
            after_reset[i].delay = 0;
          end
          after_reset.delete();
        end
        foreach (ports[p]) ports[p].drive();
        host.drive();
      end
      #(HalfPeriodTb - 1);
      if (!in_reset) begin
        foreach (ports[p]) ports[p].sample();
        host.sample();
      end
      watchdog();
      cycle++;
    end
  endtask

  function void watchdog();
    if (cycle > watchdog_limit)
      $fatal(
          1,
          "[%0d] %s: watchdog, test did not finish in %0d cycles",
          cycle,
          test_name,
          watchdog_limit
      );
    foreach (ports[p]) begin
      if (ports[p].outstanding() == 0) ports[p].last_progress = cycle;
      else if (cycle - ports[p].last_progress > hang_limit) begin
        report_outstanding();
        $fatal(1, "[%0d] %s: port %0d made no progress for %0d cycles", cycle, test_name, p,
               hang_limit);
      end
    end
  endfunction

  function void report_outstanding();
    foreach (ports[p]) begin
      foreach (ports[p].rd_out[i])
      $display(
          "  outstanding %s since %0d, %0d beats",
          ports[p].rd_out[i].name(),
          ports[p].rd_out[i].t_addr,
          ports[p].rd_out[i].rdata.size()
      );
      foreach (ports[p].wr_out[i])
      $display(
          "  outstanding %s since %0d, %0d beats sent, b %0b r %0b",
          ports[p].wr_out[i].name(),
          ports[p].wr_out[i].t_addr,
          ports[p].wr_out[i].beats_sent,
          ports[p].wr_out[i].got_b,
          ports[p].wr_out[i].got_r
      );
      if (ports[p].aw_cur != null) $display("  AW waiting %s", ports[p].aw_cur.name());
      if (ports[p].ar_cur != null) $display("  AR waiting %s", ports[p].ar_cur.name());
    end
    foreach (model.reqs[c])
    $display(
        "  D2H %s line 0x%0h cqid 0x%0h sent %0d go %0b data %0b pull %0b pulldata %0b",
        model.reqs[c].req.opcode.name(),
        model.reqs[c].req.addr,
        c,
        model.reqs[c].time_sent,
        model.reqs[c].go_seen,
        model.reqs[c].data_seen,
        model.reqs[c].pull_seen,
        model.reqs[c].pull_data_seen
    );
    foreach (model.snoops[u])
    $display(
        "  snoop %s line 0x%0h uqid 0x%0h sent %0d rsp %0b data %0b",
        model.snoops[u].req.opcode.name(),
        model.snoops[u].req.addr,
        u,
        model.snoops[u].time_sent,
        model.snoops[u].rsp_seen,
        model.snoops[u].data_seen
    );
    $display("  host credits held: req %0d rsp %0d data %0d; queued req %0d rsp %0d data %0d",
             host.cred_req, host.cred_rsp, host.cred_data, host.req_q.size(), host.rsp_q.size(),
             host.data_q.size());
  endfunction

  // ===========================================================================
  // Test helpers
  // ===========================================================================
  task wait_cycles(int n);
    repeat (n) @(posedge hvif.clk);
  endtask

  task reset_dut(int cycles);
    reset_left = cycles;
    while (reset_left != 0 || in_reset) @(posedge hvif.clk);
    @(posedge hvif.clk);
  endtask

  task wait_op(eng_op op, int limit = 20000);
    longint start = cycle;
    while (!op.done) begin
      @(posedge hvif.clk);
      if (cycle - start > longint'(limit)) begin
        report_outstanding();
        $fatal(1, "[%0d] %s: %s not done after %0d cycles", cycle, test_name, op.name(), limit);
      end
    end
  endtask

  task wait_txn(host_txn t, int limit = 20000);
    longint start = cycle;
    while (!t.done) begin
      @(posedge hvif.clk);
      if (cycle - start > longint'(limit)) begin
        report_outstanding();
        $fatal(1, "[%0d] %s: host transaction on line 0x%0h not done after %0d cycles", cycle,
               test_name, t.addr, limit);
      end
    end
  endtask

  function bit quiet();
    foreach (ports[p]) if (ports[p].outstanding() > 0) return 0;
    return host.idle() && model.reqs.size() == 0;
  endfunction

  task stop_traffic();
    foreach (ports[p]) ports[p].gen_mode = 0;
    host.cpu_enable = 0;
  endtask

  task wait_quiet(int limit = 40000);
    longint start = cycle;
    while (!quiet()) begin
      @(posedge hvif.clk);
      if (cycle - start > longint'(limit)) begin
        report_outstanding();
        $fatal(1, "[%0d] %s: traffic did not drain in %0d cycles", cycle, test_name, limit);
      end
    end
  endtask

  // Port by number, folded onto the ports of a smaller build
  function eng_agent port_agent(int port);
    return ports[port%ports.size()];
  endfunction

  // Read one line on a port and wait for it
  task read_line(int port, line_addr_t line, bit alloc = 1, output eng_op op);
    port = port % ports.size();
    op = ports[port].read_line(line, alloc, axi_id_t'(port * 16));
    ports[port].push(op);
    wait_op(op);
  endtask

  task write_bytes(int port, line_addr_t line, line_t data, mask_t mask, bit alloc,
                   output eng_op op);
    port = port % ports.size();
    op = ports[port].write_bytes(line, data, mask, alloc, axi_id_t'(port * 16 + 1));
    ports[port].push(op);
    wait_op(op);
  endtask

  // ===========================================================================
  // Data RAM error injection
  // ===========================================================================
  // A line sits in its bank's RAM of the way's group, at row set * 4 + way % 4.
  // Code word bits 0 to 511 are the data (byte 0 lowest) and bit 512 + 8w + c
  // is check bit c of word w.
  task flip_code_bit(line_addr_t line, int way, int position);
    ram_flip_t flip;
    int        set = int'((line / line_addr_t'(NumBanks)) % line_addr_t'(cfg.bank_sets));
    if (!backdoor_built)
      $fatal(1, "[%0d] %s: testbench built without the data RAM backdoor", cycle, test_name);
    flip.bank     = int'(line % line_addr_t'(NumBanks));
    flip.group    = way / int'(WaysPerGroup);
    flip.row      = set * int'(WaysPerGroup) + way % int'(WaysPerGroup);
    flip.position = position;
    functional_cover.flip(line, position);
    ram_flips.push_back(flip);
    while (ram_flips.size() > 0) @(posedge hvif.clk);
    @(posedge hvif.clk);
  endtask

  // ===========================================================================
  // Registers
  // ===========================================================================
  task csr_write(logic [11:0] addr, logic [31:0] data);
    functional_cover.csr_write(addr, data);
    apb.write(addr, data);
  endtask

  task csr_read(logic [11:0] addr, output logic [31:0] data);
    apb.read(addr, data);
  endtask

  task set_port_part(int port, int part);
    logic [31:0] value;
    csr_read(12'h010, value);
    value[port*4+:4] = 4'(part);
    csr_write(12'h010, value);
  endtask

  task set_way_mask(int part, logic [7:0] mask);
    csr_write(12'(12'h100 + 16 * part), {24'd0, mask});
  endtask

  task set_trackers(int part, int reserve, int cap);
    csr_write(12'(12'h104 + 16 * part), {8'd0, 8'(cap), 8'd0, 8'(reserve)});
  endtask

  task set_policy(int part, bit read_any, bit write_cur);
    csr_write(12'(12'h10c + 16 * part), {30'd0, write_cur, read_any});
  endtask

  task set_weights(logic [7:0] weights[8]);
    csr_write(12'h014, {weights[3], weights[2], weights[1], weights[0]});
    csr_write(12'h018, {weights[7], weights[6], weights[5], weights[4]});
  endtask

  task set_evict(int part, int entries, int pulls);
    csr_write(12'(12'h108 + 16 * part), {18'd0, 6'(pulls), 3'd0, 5'(entries)});
  endtask

  // 48-bit counter: the low word latches the high word
  task read_counter(int part, int kind, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    csr_read(12'('h400 + 64 * part + 8 * kind), low);
    csr_read(12'('h404 + 64 * part + 8 * kind), high);
    value = longint'({high[15:0], low});
    functional_cover.counter(part, kind, value);
  endtask

  task start_flush(flush_cmd_e cmd, int part, line_addr_t line);
    logic [PaddrWidth-1:0] paddr = paddr_of(line);
    csr_write(12'h034, {paddr[31:6], 6'd0});
    csr_write(12'h038, {12'd0, paddr[51:32]});
    csr_write(12'h030, {25'd0, 3'(part), 2'd0, 2'(cmd)});
    if (cmd == FlushAddr) model.flush_addr_begin(line);
    model.flush_begin(int'(cmd), part, line);
    $display("[%0d] %s: %s partition %0d line 0x%0h written", cycle, test_name, cmd.name(), part,
             line);
  endtask

  // Poll FLUSH_STATUS until done; last_busy is the last cycle busy was read
  task wait_flush(output longint last_busy, output longint done_at, input int limit = 100000);
    logic [31:0] status;
    longint      start = cycle;
    last_busy = -1;
    forever begin
      csr_read(12'h03c, status);
      // the status was sampled two cycles before the read returns
      if (status[0]) last_busy = cycle - 2;
      else break;
      if (cycle - start > longint'(limit)) begin
        report_outstanding();
        $fatal(1, "[%0d] %s: flush still busy after %0d cycles", cycle, test_name, limit);
      end
    end
    done_at = cycle;
    model.flush_end();
    functional_cover.flush_done();
    if (!status[1])
      model.error($sformatf("FLUSH_STATUS 0x%0h: busy cleared without last flush done", status));
  endtask

  // ===========================================================================
  // Results
  // ===========================================================================
  function void measure(string name, real value);
    $display("MEASURE %s %0.4f", name, value);
  endfunction

  function void summary();
    string text = "";
    $display("[%0d] %s: %0d checks, %0d errors, %0d snoops, %0d GO, %0d H2D data", cycle, test_name,
             model.checks, model.errors, host.snoops_sent, host.go_sent, host.data_sent);
    foreach (model.d2h_count[op])
    text = {text, $sformatf(" %s=%0d", op.name(), model.d2h_count[op])};
    $display("  D2H requests:%s", text);
    text = "";
    foreach (model.rsp_count[k]) text = {text, $sformatf(" [%s]=%0d", k, model.rsp_count[k])};
    $display("  snoop outcomes:%s", text);
    foreach (ports[p])
    $display("  port %0d: %0d reads, %0d writes", p, ports[p].reads_done, ports[p].writes_done);
  endfunction

  task finish(bit target_met = 1, string why = "");
    stop_traffic();
    wait_quiet();
    wait_cycles(20);
    // a victim can leave for the host after the ports and trackers are idle
    while (!quiet()) begin
      wait_quiet();
      wait_cycles(20);
    end
    model.final_checks();
    summary();
    if (model.errors != 0) $fatal(1, "%s: %0d scoreboard errors", test_name, model.errors);
    if (!target_met) $fatal(1, "%s: target not met: %s", test_name, why);
    $display("TEST PASSED %s", test_name);
    $finish;
  endtask
endclass
