// -----------------------------------------------------------------------------
// tb_port_review.sv : engine port corner cases from the RTL reading
// -----------------------------------------------------------------------------
module tb_port_review;
  import dh_pkg::*;
  import dh_port_pkg::*;

  localparam int unsigned PortIndex = 1;
  localparam int OutcomeDelay = 3;
  localparam int DataDelay = 2;
  localparam int HangLimit = 4000;
  localparam int MaxCycles = 200000;
  localparam logic [PaddrWidth-1:0] PageBase = 52'h0_0000_0012_3000;

  // ===========================================================================
  // Clock, reset, cycle count
  // ===========================================================================
  logic clk;
  logic rst_n_async;
  logic rst_n_sync;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > MaxCycles) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  end

  // The port sees the synchronized reset, as inside dh_top. The power-on
  // edge is given by the bench, because the synchronizer may come up low.
  dh_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n_sync)
  );

  logic power_on_n;
  logic power_on_done;

  assign rst_n = power_on_done ? rst_n_sync : power_on_n;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic           eng_awvalid;
  logic           eng_awready;
  axi_aw_t        eng_aw;
  logic           eng_wvalid;
  logic           eng_wready;
  axi_w_t         eng_w;
  logic           eng_bvalid;
  logic           eng_bready;
  axi_b_t         eng_b;
  logic           eng_arvalid;
  logic           eng_arready;
  axi_ar_t        eng_ar;
  logic           eng_rvalid;
  logic           eng_rready;
  axi_r_t         eng_r;
  logic           port_arb_req_valid;
  port_req_t      port_arb_req;
  line_data_t     port_arb_req_wdata;
  line_strb_t     port_arb_req_wstrb;
  logic           arb_port_req_ready;
  outcome_t       tag_outcome_t3      [NumBanks];
  port_cpl_t      data_port_cpl_d4    [NumBanks];
  line_data_t     data_port_line_d4   [NumBanks];
  port_cpl_t      mshr_port_cpl;
  line_data_t     mshr_port_cpl_line;
  logic           port_mshr_cpl_ready;
  trk_wake_t      mshr_port_wake;
  merge_wake_t    mshr_port_merge_wake;
  merge_back_t    port_mshr_back;
  trk_release_t   mshr_rel_trk        [NumBanks];
  evict_release_t evict_rel;
  logic           csr_port_flush_done;

  dh_port #(
      .PortIndex(PortIndex)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_awvalid         (eng_awvalid),
      .eng_awready         (eng_awready),
      .eng_aw              (eng_aw),
      .eng_wvalid          (eng_wvalid),
      .eng_wready          (eng_wready),
      .eng_w               (eng_w),
      .eng_bvalid          (eng_bvalid),
      .eng_bready          (eng_bready),
      .eng_b               (eng_b),
      .eng_arvalid         (eng_arvalid),
      .eng_arready         (eng_arready),
      .eng_ar              (eng_ar),
      .eng_rvalid          (eng_rvalid),
      .eng_rready          (eng_rready),
      .eng_r               (eng_r),
      .port_arb_req_valid  (port_arb_req_valid),
      .port_arb_req        (port_arb_req),
      .port_arb_req_wdata  (port_arb_req_wdata),
      .port_arb_req_wstrb  (port_arb_req_wstrb),
      .arb_port_req_ready  (arb_port_req_ready),
      .tag_outcome_t3      (tag_outcome_t3),
      .data_port_cpl_d4    (data_port_cpl_d4),
      .data_port_line_d4   (data_port_line_d4),
      .mshr_port_cpl       (mshr_port_cpl),
      .mshr_port_cpl_line  (mshr_port_cpl_line),
      .port_mshr_cpl_ready (port_mshr_cpl_ready),
      .mshr_port_wake      (mshr_port_wake),
      .mshr_port_merge_wake(mshr_port_merge_wake),
      .port_mshr_back      (port_mshr_back),
      .mshr_rel_trk        (mshr_rel_trk),
      .evict_rel           (evict_rel),
      .csr_port_flush_done (csr_port_flush_done)
  );

  // ===========================================================================
  // Pipeline model
  // ===========================================================================
  // Every input changes at the falling edge. A request accepted in cycle c
  // gets OutDone in cycle c+3 and its data completion in cycle c+5, on the
  // bank of its line, so no two land on one bank in one cycle.
  port_req_t accepted_at      [int];
  int        accepted_total;
  int        accepted_atomics;

  always @(negedge clk) begin
    for (int b = 0; b < int'(NumBanks); b++) begin
      tag_outcome_t3[b]    = '0;
      data_port_cpl_d4[b]  = '0;
      data_port_line_d4[b] = '0;
    end
    if (!rst_n) begin
      accepted_at.delete();
    end
    if (accepted_at.exists(cycle - OutcomeDelay)) begin
      port_req_t req;
      int        bank;
      req                          = accepted_at[cycle-OutcomeDelay];
      bank                         = int'(req.addr[BankWidth-1:0]);
      tag_outcome_t3[bank].valid   = 1'b1;
      tag_outcome_t3[bank].src     = SrcPort;
      tag_outcome_t3[bank].kind    = req.kind;
      tag_outcome_t3[bank].outcome = OutDone;
      tag_outcome_t3[bank].port    = port_idx_t'(PortIndex);
      tag_outcome_t3[bank].slot    = req.slot;
      tag_outcome_t3[bank].addr    = req.addr;
      tag_outcome_t3[bank].hit     = 1'b1;
    end
    if (accepted_at.exists(cycle - OutcomeDelay - DataDelay)) begin
      port_req_t req;
      int        bank;
      req                             = accepted_at[cycle-OutcomeDelay-DataDelay];
      bank                            = int'(req.addr[BankWidth-1:0]);
      data_port_cpl_d4[bank].valid    = 1'b1;
      data_port_cpl_d4[bank].port     = port_idx_t'(PortIndex);
      data_port_cpl_d4[bank].slot     = req.slot;
      data_port_cpl_d4[bank].resp     = AxiRespOkay;
      data_port_cpl_d4[bank].has_data = (req.kind != OpWrite);
      data_port_line_d4[bank]         = {16{req.addr[31:0]}};
      accepted_at.delete(cycle - OutcomeDelay - DataDelay);
    end
    #1;
    if (rst_n && port_arb_req_valid && arb_port_req_ready) begin
      accepted_at[cycle] = port_arb_req;
      accepted_total++;
      if (port_arb_req.kind == OpAtomic) begin
        accepted_atomics++;
      end
    end
  end

  // ===========================================================================
  // Response monitor
  // ===========================================================================
  int        r_beats      [int];
  int        r_lasts      [int];
  int        b_count      [int];
  axi_resp_e b_resp_last  [int];
  int        last_progress;

  always @(negedge clk) begin
    #2;
    if (!rst_n) begin
      r_beats.delete();
      r_lasts.delete();
      b_count.delete();
      b_resp_last.delete();
      last_progress = cycle;
    end else begin
      if (eng_rvalid && eng_rready) begin
        int id;
        id = int'(eng_r.id);
        r_beats[id] = r_beats.exists(id) ? r_beats[id] + 1 : 1;
        if (eng_r.last) begin
          r_lasts[id] = r_lasts.exists(id) ? r_lasts[id] + 1 : 1;
        end
        last_progress = cycle;
      end
      if (eng_bvalid && eng_bready) begin
        int id;
        id = int'(eng_b.id);
        b_count[id]     = b_count.exists(id) ? b_count[id] + 1 : 1;
        b_resp_last[id] = eng_b.resp;
        last_progress   = cycle;
      end
    end
  end

  function automatic int r_beats_of(int id);
    return r_beats.exists(id) ? r_beats[id] : 0;
  endfunction

  function automatic int b_count_of(int id);
    return b_count.exists(id) ? b_count[id] : 0;
  endfunction

  // ===========================================================================
  // Engine drivers
  // ===========================================================================
  task automatic idle_inputs();
    eng_awvalid = 1'b0;
    eng_aw      = '0;
    eng_wvalid  = 1'b0;
    eng_w       = '0;
    eng_arvalid = 1'b0;
    eng_ar      = '0;
  endtask

  // Each handshake is decided from the ready seen after the falling edge,
  // which no input changes again before the rising edge
  task automatic send_aw(axi_aw_t aw, int limit, output bit taken);
    int start;
    start       = cycle;
    taken       = 1'b0;
    eng_awvalid = 1'b1;
    eng_aw      = aw;
    while (!taken && (cycle - start < limit)) begin
      #1;
      taken = eng_awready;
      @(negedge clk);
    end
    eng_awvalid = 1'b0;
  endtask

  task automatic send_ar(axi_ar_t ar, int limit, output bit taken);
    int start;
    start       = cycle;
    taken       = 1'b0;
    eng_arvalid = 1'b1;
    eng_ar      = ar;
    while (!taken && (cycle - start < limit)) begin
      #1;
      taken = eng_arready;
      @(negedge clk);
    end
    eng_arvalid = 1'b0;
  endtask

  task automatic send_w(axi_w_t w, int limit, output bit taken);
    int start;
    start      = cycle;
    taken      = 1'b0;
    eng_wvalid = 1'b1;
    eng_w      = w;
    while (!taken && (cycle - start < limit)) begin
      #1;
      taken = eng_wready;
      @(negedge clk);
    end
    eng_wvalid = 1'b0;
  endtask

  task automatic reset_port();
    @(negedge clk);
    rst_n_async = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n_async = 1'b1;
    while (!rst_n) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  // Each case starts from its own reset, and the test passes only when every
  // case does
  int failures;

  function automatic void report(string name, bit pass, string detail);
    $display("%s %s: %s", pass ? "PASS" : "FAIL", name, detail);
    if (!pass) begin
      failures++;
    end
  endfunction

  // An AXI address is accepted from the second cycle after the synchronized
  // release (interface specification, clock and reset)
  task automatic case_ready_after_release();
    int released;
    bit ar_first;
    bit aw_first;
    bit ar_second;
    bit aw_second;
    @(negedge clk);
    rst_n_async = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n_async = 1'b1;
    #1;
    while (!rst_n) begin
      @(negedge clk);
      #1;
    end
    released = cycle;
    ar_first = eng_arready;
    aw_first = eng_awready;
    @(negedge clk);
    #1;
    ar_second = eng_arready;
    aw_second = eng_awready;
    report("ready_after_release", ar_second && aw_second, $sformatf(
           "cycle %0d is the first with the synchronized reset released: arready %0b awready %0b, then arready %0b awready %0b, expected 1 1 in the second cycle",
           released,
           ar_first,
           aw_first,
           ar_second,
           aw_second
           ));
    repeat (4) @(negedge clk);
  endtask

  // An atomic with a WRAP burst is answered SLVERR and not performed
  // (interface specification, atomics), here with AWLEN 0. The same atomic
  // as INCR is the bench's own control.
  task automatic case_atomic(string name, axi_burst_e burst);
    axi_aw_t   aw;
    axi_w_t    w;
    bit        taken;
    int        start;
    int        atomics_before;
    bit        expect_err;
    axi_resp_e resp_seen;
    axi_resp_e resp_expected;
    reset_port();
    expect_err     = (burst != AxiBurstIncr);
    atomics_before = accepted_atomics;
    aw             = '0;
    aw.id          = 8'h31;
    aw.addr        = PageBase + 52'h104;
    aw.len         = 8'd0;
    aw.size        = 3'd2;
    aw.burst       = burst;
    aw.cache       = 4'b1111;
    aw.atop        = 6'b01_0_000;
    send_aw(aw, 100, taken);
    w      = '0;
    w.data = {8{32'h0000_0001}};
    w.strb = 32'h0000_00F0;
    w.last = 1'b1;
    send_w(w, 100, taken);
    start = cycle;
    while ((b_count_of(int'(aw.id)) == 0) && (cycle - start < 200)) @(negedge clk);
    repeat (20) @(negedge clk);
    resp_seen     = (b_count_of(int'(aw.id)) > 0) ? b_resp_last[int'(aw.id)] : AxiRespDecErr;
    resp_expected = expect_err ? AxiRespSlvErr : AxiRespOkay;
    report(name, (b_count_of(int'(aw.id)
           ) == 1) && (resp_seen == resp_expected) &&
               ((accepted_atomics - atomics_before) == (expect_err ? 0 : 1)),
           $sformatf(
           "AtomicStore, %s, AWLEN 0: %0d B (resp %s), %0d atomic line requests presented, expected 1 B (resp %s) and %0d presented",
           burst.name(),
           b_count_of(
               int'(aw.id)
           ),
           resp_seen.name(),
           accepted_atomics - atomics_before,
           resp_expected.name(),
           expect_err ? 0 : 1
           ));
  endtask

  // A WRAP write that starts inside a line holds its first line's entry
  // until its wrapped beats. A read of that line formed before those beats
  // waits behind the entry, and the later lines of the read fill the table
  // while the engine has not yet sent the W beats of the write's second line.
  // With no delay on W the case is the bench's own control.
  task automatic case_wrap_write_read(string name, int w_delay);
    axi_aw_t aw;
    axi_ar_t ar;
    axi_w_t  w;
    bit      taken;
    bit      w_taken[4];
    int      start;
    int      stuck_at;
    int      held;
    int      filling;
    reset_port();

    // AW: WRAP of 4 beats of 32 bytes over lines 0 and 1 of the page, from 0x20
    aw       = '0;
    aw.id    = 8'h41;
    aw.addr  = PageBase + 52'h020;
    aw.len   = 8'd3;
    aw.size  = 3'd5;
    aw.burst = AxiBurstWrap;
    aw.cache = 4'b1111;
    send_aw(aw, 100, taken);

    // First W beat, bytes 0x20 to 0x3F of line 0
    w      = '0;
    w.data = {8{32'hA5A5_0001}};
    w.strb = '1;
    w.last = 1'b0;
    send_w(w, 100, w_taken[0]);
    repeat (4) @(negedge clk);

    // AR: the whole 4 KiB page from line 0, 64 lines
    ar       = '0;
    ar.id    = 8'h42;
    ar.addr  = PageBase;
    ar.len   = 8'd127;
    ar.size  = 3'd5;
    ar.burst = AxiBurstIncr;
    ar.cache = 4'b1111;
    send_ar(ar, 100, taken);

    // The engine sends the rest of the write after w_delay cycles
    repeat (w_delay) @(negedge clk);
    w.data = {8{32'hA5A5_0002}};
    send_w(w, HangLimit, w_taken[1]);
    if (w_taken[1]) begin
      w.data = {8{32'hA5A5_0003}};
      send_w(w, HangLimit, w_taken[2]);
      w.data = {8{32'hA5A5_0004}};
      w.last = 1'b1;
      send_w(w, HangLimit, w_taken[3]);
    end
    start = cycle;
    while (((b_count_of(
        int'(aw.id)
    ) == 0) || (r_beats_of(
        int'(ar.id)
    ) < 128)) && (cycle - last_progress < HangLimit) && (cycle - start < 20 * HangLimit)) begin
      @(negedge clk);
    end
    stuck_at = last_progress;
    held     = 0;
    filling  = 0;
    for (int e = 0; e < int'(PortOutstanding); e++) begin
      held += int'(dut.u_table.ent_q[e].state != EntIdle);
      filling += int'(dut.u_table.ent_q[e].state == EntFill);
    end
    report(name, w_taken[1] && (b_count_of(int'(aw.id)) == 1) && (r_beats_of(int'(ar.id)) == 128),
           $sformatf(
           "W beats 2 to 4 sent %0d cycles after the AR, beat 2 taken %0b, B %0d, R beats %0d of 128, table %0d of %0d entries (%0d filling), no progress since cycle %0d; expected the write's B and all 128 R beats",
           w_delay,
           w_taken[1],
           b_count_of(
               int'(aw.id)
           ),
           r_beats_of(
               int'(ar.id)
           ),
           held,
           PortOutstanding,
           filling,
           stuck_at
           ));
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    rst_n_async          = 1'b1;
    arb_port_req_ready   = 1'b1;
    eng_rready           = 1'b1;
    eng_bready           = 1'b1;
    mshr_port_cpl        = '0;
    mshr_port_cpl_line   = '0;
    mshr_port_wake       = '0;
    mshr_port_merge_wake = '0;
    evict_rel            = '0;
    csr_port_flush_done  = 1'b0;
    for (int b = 0; b < int'(NumBanks); b++) begin
      mshr_rel_trk[b] = '0;
    end
    accepted_total   = 0;
    accepted_atomics = 0;
    failures         = 0;
    idle_inputs();
    power_on_n    = 1'b1;
    power_on_done = 1'b0;
    #1;
    rst_n_async = 1'b0;
    power_on_n  = 1'b0;
    #1;
    power_on_done = 1'b1;
    repeat (4) @(negedge clk);

    case_ready_after_release();
    case_atomic("incr_atomic", AxiBurstIncr);
    case_atomic("wrap_atomic", AxiBurstWrap);
    case_wrap_write_read("wrap_write_read_prompt", 0);
    case_wrap_write_read("wrap_write_read", 200);

    if (failures == 0) begin
      $display("TEST PASSED port_review");
    end else begin
      $display("TEST FAILED port_review: %0d of 5 cases failed", failures);
    end
    $finish;
  end

endmodule
