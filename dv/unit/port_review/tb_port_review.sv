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
  port_credit_t   port_mshr_cpl_credit;
  trk_wake_t      mshr_port_wake;
  merge_wake_t    mshr_port_merge_wake;
  merge_back_t    port_mshr_back;
  trk_release_t   mshr_rel_trk        [NumBanks];
  evict_release_t evict_rel;
  logic           csr_port_flush_done;
  port_head_t     port_tag_head;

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
      .port_mshr_cpl_credit(port_mshr_cpl_credit),
      .mshr_port_wake      (mshr_port_wake),
      .mshr_port_merge_wake(mshr_port_merge_wake),
      .port_mshr_back      (port_mshr_back),
      .mshr_rel_trk        (mshr_rel_trk),
      .evict_rel           (evict_rel),
      .csr_port_flush_done (csr_port_flush_done),
      .port_tag_head       (port_tag_head)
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
  // Ready rows with W beats ahead of their AW
  // ===========================================================================
  // The rows of the interface specification are computed here from the pins
  // alone: line requests held, accepted bursts that still owe W beats, refused
  // beats and the AW queue. Each sample is taken after the falling edge, when
  // every input of the cycle is set.
  localparam int PortFull = 32;

  typedef struct {
    int  cycle;
    bit  arvalid;
    bit  arready;
    bit  awvalid;
    bit  awready;
    bit  wvalid;
    bit  wready;
    bit  rshake;
    int  rid;
    bit  rlast;
    bit  bshake;
    int  bid;
  } pin_sample_t;

  typedef struct {
    bit is_write;
    int id;
    int lines;
    int beats;
    int t_addr;
    int w_end;
    int done_at;
  } burst_rec_t;

  pin_sample_t pin_log[$];
  bit          pin_logging;

  always @(negedge clk) begin
    #3;
    if (pin_logging) begin
      pin_sample_t pins;
      pins.cycle   = cycle;
      pins.arvalid = eng_arvalid;
      pins.arready = eng_arready;
      pins.awvalid = eng_awvalid;
      pins.awready = eng_awready;
      pins.wvalid  = eng_wvalid;
      pins.wready  = eng_wready;
      pins.rshake  = eng_rvalid && eng_rready;
      pins.rid     = int'(eng_r.id);
      pins.rlast   = eng_r.last;
      pins.bshake  = eng_bvalid && eng_bready;
      pins.bid     = int'(eng_b.id);
      pin_log.push_back(pins);
    end
  end

  function automatic axi_ar_t row_ar(int id, int line, int beats);
    axi_ar_t ar;
    ar       = '0;
    ar.id    = axi_id_t'(id);
    ar.addr  = PageBase + 52'h10_0000 + 52'(line * 64);
    ar.len   = 8'(beats - 1);
    ar.size  = 3'd5;
    ar.burst = AxiBurstIncr;
    ar.cache = 4'b1111;
    return ar;
  endfunction

  function automatic axi_aw_t row_aw(int id, int line, int lines);
    axi_aw_t aw;
    aw       = '0;
    aw.id    = axi_id_t'(id);
    aw.addr  = PageBase + 52'h20_0000 + 52'(line * 64);
    aw.len   = 8'(2 * lines - 1);
    aw.size  = 3'd5;
    aw.burst = AxiBurstIncr;
    aw.cache = 4'b1111;
    return aw;
  endfunction

  task automatic send_beats(int beats);
    axi_w_t w;
    bit     taken;
    for (int k = 0; k < beats; k++) begin
      w      = '0;
      w.data = {8{32'(k + 1)}};
      w.strb = '1;
      w.last = (k == beats - 1);
      send_w(w, HangLimit, taken);
    end
  endtask

  // Pins against the rows; returns the number of wrong cycles
  function automatic int rows_check(string name, ref burst_rec_t bursts[$], output int full_cycles,
                                    output int early_beats);
    int first;
    int cycles;
    int held_lo[];
    int held_hi[];
    bit ar_must[];
    bit ar_may[];
    bit aw_must[];
    bit aw_may[];
    int ar_order[$];
    int aw_order[$];
    int beats_seen[int];
    int w_next;
    int w_got;
    int wrong;
    first       = pin_log[0].cycle;
    cycles      = pin_log.size();
    held_lo     = new[cycles];
    held_hi     = new[cycles];
    ar_must     = new[cycles];
    ar_may      = new[cycles];
    aw_must     = new[cycles];
    aw_may      = new[cycles];
    full_cycles = 0;
    early_beats = 0;
    wrong       = 0;
    foreach (bursts[i]) begin
      bursts[i].t_addr  = -1;
      bursts[i].w_end   = -1;
      bursts[i].done_at = -1;
      if (bursts[i].is_write) aw_order.push_back(i);
      else ar_order.push_back(i);
    end

    // Handshakes, R and B by ID, W beats in AW order
    w_next = 0;
    w_got  = 0;
    while ((w_next < aw_order.size()) && (bursts[aw_order[w_next]].beats == 0)) w_next++;
    foreach (pin_log[k]) begin
      int c;
      c = pin_log[k].cycle;
      if (pin_log[k].arvalid && pin_log[k].arready) begin
        foreach (ar_order[j]) begin
          if (bursts[ar_order[j]].t_addr < 0) begin
            bursts[ar_order[j]].t_addr = c;
            break;
          end
        end
      end
      if (pin_log[k].awvalid && pin_log[k].awready) begin
        foreach (aw_order[j]) begin
          if (bursts[aw_order[j]].t_addr < 0) begin
            bursts[aw_order[j]].t_addr = c;
            break;
          end
        end
      end
      if (pin_log[k].rshake) begin
        foreach (bursts[i]) begin
          if (!bursts[i].is_write && (bursts[i].id == pin_log[k].rid)) begin
            beats_seen[i] = beats_seen.exists(i) ? beats_seen[i] + 1 : 1;
            if (beats_seen[i] == bursts[i].beats) bursts[i].done_at = c;
          end
        end
      end
      if (pin_log[k].bshake) begin
        foreach (bursts[i]) begin
          if (bursts[i].is_write && (bursts[i].id == pin_log[k].bid)) bursts[i].done_at = c;
        end
      end
      if (pin_log[k].wvalid && (w_next < aw_order.size())) begin
        burst_rec_t owner;
        owner = bursts[aw_order[w_next]];
        if (!pin_log[k].wready && ((owner.t_addr < 0) || (owner.t_addr >= c))) early_beats++;
        // A beat refused once its AW has been accepted holds AR off in the next cycle
        if (!pin_log[k].wready && (owner.t_addr >= 0) && (owner.t_addr < c) && (k + 1 < cycles)) begin
          ar_must[k+1] = 1'b1;
          ar_may[k+1]  = 1'b1;
        end
        if (pin_log[k].wready) begin
          w_got++;
          if (w_got == owner.beats) begin
            bursts[aw_order[w_next]].w_end = c;
            w_next++;
            w_got = 0;
          end
        end
      end
    end

    // Line requests held, lower and upper bound
    foreach (bursts[i]) begin
      if (bursts[i].t_addr < 0 || bursts[i].done_at < 0) begin
        $display("%s: burst %0d (ID %0h) not finished in the log", name, i, bursts[i].id);
        return cycles;
      end
      for (int k = bursts[i].t_addr + 1 - first; k < cycles; k++) begin
        if (k + first <= bursts[i].done_at) held_lo[k] += bursts[i].lines;
        if (k + first <= bursts[i].done_at + 1) held_hi[k] += bursts[i].lines;
      end
    end

    // Full, pair and AW rows
    for (int k = 0; k < cycles; k++) begin
      if (held_lo[k] >= PortFull) begin
        ar_must[k] = 1'b1;
        aw_must[k] = 1'b1;
        full_cycles++;
      end
      if (held_hi[k] >= PortFull) begin
        ar_may[k] = 1'b1;
        aw_may[k] = 1'b1;
      end
    end
    foreach (ar_order[i]) begin
      foreach (aw_order[j]) begin
        burst_rec_t rd;
        burst_rec_t wr;
        int         k;
        int         lines;
        rd = bursts[ar_order[i]];
        wr = bursts[aw_order[j]];
        k  = rd.t_addr - first;
        if ((rd.t_addr == wr.t_addr) && (k + 1 < cycles)) begin
          lines = (rd.lines > wr.lines) ? rd.lines : wr.lines;
          if (2 * lines >= PortFull - held_lo[k]) begin
            ar_must[k+1] = 1'b1;
            aw_must[k+1] = 1'b1;
          end
          if (2 * lines >= PortFull - held_hi[k]) begin
            ar_may[k+1] = 1'b1;
            aw_may[k+1] = 1'b1;
          end
        end
      end
    end
    for (int j = 1; j < aw_order.size(); j++) begin
      for (int c = bursts[aw_order[j]].t_addr + 1; c <= bursts[aw_order[j-1]].w_end; c++) begin
        if (c - first < cycles) begin
          aw_must[c-first] = 1'b1;
          aw_may[c-first]  = 1'b1;
        end
      end
    end

    // Pins against the rows
    for (int k = 0; k < cycles; k++) begin
      int    c;
      int    owed;
      string text;
      c    = first + k;
      owed = 0;
      text = "";
      foreach (aw_order[j]) begin
        if ((bursts[aw_order[j]].t_addr < c) && (bursts[aw_order[j]].w_end >= c)) owed++;
      end
      if (pin_log[k].arready && ar_must[k]) text = "arready 1 with a row holding";
      else if (!pin_log[k].arready && !ar_may[k]) text = "arready 0 with no row holding";
      else if (pin_log[k].awready && aw_must[k]) text = "awready 1 with a row holding";
      else if (!pin_log[k].awready && !aw_may[k]) text = "awready 0 with no row holding";
      else if ((owed > 0) && (held_hi[k] < PortFull) && !pin_log[k].wready)
        text = "wready 0 with W beats owed and the port not full";
      if (text != "") begin
        if (wrong < 8) begin
          $display("%s: %s at cycle %0d, %0d to %0d line requests held", name, text, c, held_lo[k],
                   held_hi[k]);
        end
        wrong++;
      end
    end
    return wrong;
  endfunction

  // Responses that end a case
  localparam int LastWriteId = 'hC1;
  localparam int WaitingReadId = 'h90;

  function automatic bit w_ahead_done();
    return (b_count_of(LastWriteId) > 0) && (r_beats_of(WaitingReadId) == 2);
  endfunction

  // The held line requests are built from one-line reads of one and two beats and
  // one-line and two-line writes, with R and B held. A one-line and a two-line
  // write then send all their W beats before their AW, and a read waits on AR.
  // B and then R are released, and every cycle is checked against the rows.
  task automatic case_w_ahead(string name, int held);
    burst_rec_t bursts[$];
    axi_ar_t    ars   [$];
    axi_aw_t    aws   [$];
    int         fill_writes;
    int         wrong;
    int         full_cycles;
    int         early_beats;
    int         start;
    bit         taken;
    reset_port();
    eng_rready  = 1'b0;
    eng_bready  = 1'b0;
    pin_log.delete();
    pin_logging = 1'b1;

    // Bursts in the order of their address channels
    for (int k = 0; k < 16; k++) begin
      ars.push_back(row_ar('h80 + k, k, (k < 8) ? 1 : 2));
      bursts.push_back('{0, 'h80 + k, 1, (k < 8) ? 1 : 2, -1, -1, -1});
    end
    fill_writes = held - 16 - 8;
    for (int k = 0; k < 4 + fill_writes; k++) begin
      int lines;
      lines = (k < 4) ? 2 : 1;
      aws.push_back(row_aw('hA0 + k, 4 * k, lines));
      bursts.push_back('{1, 'hA0 + k, lines, 2 * lines, -1, -1, -1});
    end

    // Held line requests
    fork
      foreach (ars[k]) send_ar(ars[k], HangLimit, taken);
      foreach (aws[k]) send_aw(aws[k], HangLimit, taken);
      foreach (aws[k]) send_beats(int'(aws[k].len) + 1);
    join
    repeat (10) @(negedge clk);

    // W beats ahead of their AW, and a read waiting
    aws.delete();
    aws.push_back(row_aw('hC0, 60, 1));
    aws.push_back(row_aw(LastWriteId, 62, 2));
    bursts.push_back('{1, 'hC0, 1, 2, -1, -1, -1});
    bursts.push_back('{1, LastWriteId, 2, 4, -1, -1, -1});
    ars.delete();
    ars.push_back(row_ar(WaitingReadId, 40, 2));
    bursts.push_back('{0, WaitingReadId, 1, 2, -1, -1, -1});
    fork
      begin
        send_beats(2);
        send_beats(4);
      end
      begin
        repeat (8) @(negedge clk);
        foreach (aws[k]) send_aw(aws[k], HangLimit, taken);
      end
      begin
        repeat (4) @(negedge clk);
        send_ar(ars[0], HangLimit, taken);
      end
      begin
        repeat (40) @(negedge clk);
        eng_bready = 1'b1;
        repeat (20) @(negedge clk);
        eng_rready = 1'b1;
      end
    join
    start = cycle;
    while (!w_ahead_done() && (cycle - start < HangLimit)) begin
      @(negedge clk);
    end
    repeat (8) @(negedge clk);
    pin_logging = 1'b0;
    wrong = rows_check(name, bursts, full_cycles, early_beats);
    report(name, (wrong == 0) && (full_cycles > 0) && (early_beats > 0), $sformatf(
           "%0d line requests held, then W beats ahead of their AW: %0d cycles checked, %0d against the ready rows, %0d cycles full, %0d cycles with a W beat refused ahead of its AW",
           held,
           pin_log.size(),
           wrong,
           full_cycles,
           early_beats
           ));
    eng_rready = 1'b1;
    eng_bready = 1'b1;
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
    case_w_ahead("w_ahead_full", 32);
    case_w_ahead("w_ahead_short_one", 31);
    case_w_ahead("w_ahead_short_two", 30);

    if (failures == 0) begin
      $display("TEST PASSED port_review");
    end else begin
      $display("TEST FAILED port_review: %0d of 8 cases failed", failures);
    end
    $finish;
  end

endmodule
