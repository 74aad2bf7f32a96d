// -----------------------------------------------------------------------------
// tb_port.sv : engine port unit test against a flat-memory model
// -----------------------------------------------------------------------------
module tb_port;
  import dh_pkg::*;
  import tb_port_pkg::*;

  localparam int unsigned PortIndex = 3;
  localparam longint WatchdogCycles = 600000;
  localparam int LatencyLimit = 10;
  localparam int UrgentLimit = 4;
  localparam int RandomTxns = 3000;
  localparam int LateParkTxns = 600;
  localparam int LateParkChecks = 20;
  localparam int ParkSetWait = 8;
  localparam int RHeldLimit = 1024;
  localparam int HeadOwnedCycles = 150;

  // ===========================================================================
  // Clock, reset, cycle count
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  longint now;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    now = 0;
    forever begin
      @(posedge clk);
      now <= now + 1;
      if (now > WatchdogCycles) begin
        $fatal(1, "watchdog: %0d cycles", now);
      end
    end
  end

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
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_awvalid        (eng_awvalid),
      .eng_awready        (eng_awready),
      .eng_aw             (eng_aw),
      .eng_wvalid         (eng_wvalid),
      .eng_wready         (eng_wready),
      .eng_w              (eng_w),
      .eng_bvalid         (eng_bvalid),
      .eng_bready         (eng_bready),
      .eng_b              (eng_b),
      .eng_arvalid        (eng_arvalid),
      .eng_arready        (eng_arready),
      .eng_ar             (eng_ar),
      .eng_rvalid         (eng_rvalid),
      .eng_rready         (eng_rready),
      .eng_r              (eng_r),
      .port_arb_req_valid (port_arb_req_valid),
      .port_arb_req       (port_arb_req),
      .port_arb_req_wdata (port_arb_req_wdata),
      .port_arb_req_wstrb (port_arb_req_wstrb),
      .arb_port_req_ready (arb_port_req_ready),
      .tag_outcome_t3     (tag_outcome_t3),
      .data_port_cpl_d4   (data_port_cpl_d4),
      .data_port_line_d4  (data_port_line_d4),
      .mshr_port_cpl      (mshr_port_cpl),
      .mshr_port_cpl_line (mshr_port_cpl_line),
      .port_mshr_cpl_credit(port_mshr_cpl_credit),
      .mshr_port_wake     (mshr_port_wake),
      .mshr_port_merge_wake(mshr_port_merge_wake),
      .port_mshr_back     (port_mshr_back),
      .mshr_rel_trk       (mshr_rel_trk),
      .evict_rel          (evict_rel),
      .csr_port_flush_done(csr_port_flush_done),
      .port_tag_head      (port_tag_head)
  );

  // ===========================================================================
  // Test controls
  // ===========================================================================
  int unsigned arb_ready_pct;
  int unsigned rready_mode;
  int unsigned rready_pct;
  int unsigned r_hold_limit;
  int unsigned r_hold_count;
  int unsigned bready_pct;
  int unsigned valid_gap_pct;
  bit          hits_only;
  bit          err_lines_on;
  bit          noise_on;
  bit          park_set_quiet;
  bit          urgent_wakes;
  longint      urgent_wake_cycle;
  longint      urgent_accept_cycle;
  int unsigned urgent_free_slots;
  bit          late_parks;
  outcome_e    forced_outcome[          $];
  int          forced_action [          $];
  int          forced_delay  [          $];

  // ===========================================================================
  // Memories: the reference (AXI semantics) and the pipeline model's own
  // ===========================================================================
  line_data_t  ref_mem       [line_addr_t];
  line_data_t  model_mem     [line_addr_t];

  function automatic line_data_t init_line(line_addr_t line);
    line_data_t value;
    for (int k = 0; k < LineBytes; k++) begin
      value[k*8+:8] = 8'(((longint'(line) * 64 + longint'(k)) * 64'd2654435761) >> 13);
    end
    return value;
  endfunction

  function automatic line_data_t ref_line(line_addr_t line);
    if (!ref_mem.exists(line)) begin
      ref_mem[line] = init_line(line);
    end
    return ref_mem[line];
  endfunction

  function automatic line_data_t model_line(line_addr_t line);
    if (!model_mem.exists(line)) begin
      model_mem[line] = init_line(line);
    end
    return model_mem[line];
  endfunction

  function automatic bit err_line(line_addr_t line);
    return err_lines_on && (line[8:6] == 3'b101);
  endfunction

  function automatic logic [7:0] ref_byte(paddr_t byte_addr);
    line_data_t line;
    line = ref_line(byte_addr[PaddrWidth-1:LineOffsetWidth]);
    return line[byte_addr[LineOffsetWidth-1:0]*8+:8];
  endfunction

  function automatic void ref_write_byte(paddr_t byte_addr, logic [7:0] value);
    line_data_t line;
    line = ref_line(byte_addr[PaddrWidth-1:LineOffsetWidth]);
    line[byte_addr[LineOffsetWidth-1:0]*8+:8] = value;
    ref_mem[byte_addr[PaddrWidth-1:LineOffsetWidth]] = line;
  endfunction

  // ===========================================================================
  // Transactions and their expected responses
  // ===========================================================================
  int unsigned serial_next;
  axi_txn      outstanding [  $];
  axi_txn      ar_queue    [  $];
  axi_txn      aw_queue    [  $];
  beat_t       w_data_q    [  $];
  lanes_t      w_strb_q    [  $];
  bit          w_last_q    [  $];
  axi_txn      r_expect    [256] [$];
  axi_txn      b_expect    [256] [$];
  int unsigned txns_done;

  function automatic bit burst_legal(axi_txn t);
    if (t.size > 5) begin
      return 1'b0;
    end
    if (t.burst == AxiBurstIncr) begin
      return 1'b1;
    end
    if (t.burst == AxiBurstWrap) begin
      return (t.len inside {8'd1, 8'd3, 8'd7, 8'd15}) &&
             ((t.addr & paddr_t'((1 << t.size) - 1)) == '0);
    end
    return 1'b0;
  endfunction

  function automatic void prepare_read(axi_txn t);
    paddr_t beats[$];
    t.has_r = 1'b1;
    if (!burst_legal(t)) begin
      for (int k = 0; k <= int'(t.len); k++) begin
        t.exp_rdata.push_back('0);
        t.exp_rlanes.push_back('0);
        t.exp_rresp.push_back(AxiRespSlvErr);
      end
      return;
    end
    beat_addresses(t.addr, int'(t.len), int'(t.size), t.burst, beats);
    foreach (beats[k]) begin
      lanes_t lanes;
      beat_t  data;
      paddr_t base;
      lanes = beat_lanes(beats[k], int'(t.size));
      base  = beats[k] & ~paddr_t'(31);
      data  = '0;
      for (int lane = 0; lane < AxiStrbWidth; lane++) begin
        if (lanes[lane]) begin
          data[lane*8+:8] = ref_byte(base + paddr_t'(lane));
          t.add_foot(base + paddr_t'(lane));
        end
      end
      if (err_line(beats[k][PaddrWidth-1:LineOffsetWidth])) begin
        t.exp_rresp.push_back(AxiRespSlvErr);
        t.exp_rlanes.push_back('0);
      end else begin
        t.exp_rresp.push_back(AxiRespOkay);
        t.exp_rlanes.push_back(lanes);
      end
      t.exp_rdata.push_back(data);
    end
  endfunction

  function automatic void prepare_write(axi_txn t, bit full_strobes);
    paddr_t beats[$];
    t.has_b     = 1'b1;
    t.exp_bresp = AxiRespOkay;
    if (!burst_legal(t)) begin
      t.exp_bresp = AxiRespSlvErr;
      for (int k = 0; k <= int'(t.len); k++) begin
        t.wdata.push_back({8{$urandom()}});
        t.wstrb.push_back(lanes_t'($urandom()));
      end
      return;
    end
    beat_addresses(t.addr, int'(t.len), int'(t.size), t.burst, beats);
    foreach (beats[k]) begin
      lanes_t lanes;
      lanes_t strb;
      beat_t  data;
      paddr_t base;
      lanes = beat_lanes(beats[k], int'(t.size));
      data  = {8{$urandom()}};
      strb  = full_strobes ? lanes : (lanes & lanes_t'($urandom()));
      base  = beats[k] & ~paddr_t'(31);
      t.wdata.push_back(data);
      t.wstrb.push_back(strb);
      for (int lane = 0; lane < AxiStrbWidth; lane++) begin
        if (lanes[lane]) begin
          t.add_foot(base + paddr_t'(lane));
        end
      end
      if (t.lock) begin
        continue;
      end
      if (err_line(beats[k][PaddrWidth-1:LineOffsetWidth])) begin
        t.exp_bresp = AxiRespSlvErr;
      end else begin
        for (int lane = 0; lane < AxiStrbWidth; lane++) begin
          if (strb[lane]) begin
            ref_write_byte(base + paddr_t'(lane), data[lane*8+:8]);
          end
        end
      end
    end
  endfunction

  // compare_hit makes an AtomicCompare operand equal to the stored value
  function automatic void prepare_atomic(axi_txn t, bit compare_hit);
    int         kind;
    int         outbound;
    int         location;
    bit         legal;
    paddr_t     container;
    line_addr_t line;
    line_data_t operand;
    line_data_t old_line;
    beat_t      data;
    lanes_t     strb;

    t.has_b     = 1'b1;
    t.has_r     = t.atop[5];
    t.exp_bresp = AxiRespOkay;
    legal       = 1'b1;
    unique case (t.atop[5:4])
      2'b01: kind = 0;
      2'b10: kind = 1;
      2'b11: begin
        if (t.atop[3:0] == 4'b0000) begin
          kind = 2;
        end else if (t.atop[3:0] == 4'b0001) begin
          kind = 3;
        end else begin
          kind  = 2;
          legal = 1'b0;
        end
      end
      default: begin
        kind  = 0;
        legal = 1'b0;
      end
    endcase
    outbound = 1 << t.size;
    location = (kind == 3) ? outbound / 2 : outbound;
    if (kind == 3) begin
      legal &= (t.size >= 1) && (t.size <= 5);
    end else begin
      legal &= (t.size <= 3);
    end
    legal &= (t.addr % paddr_t'(location)) == 0;
    legal &= (t.len == 0) && (t.burst == AxiBurstIncr) && !t.lock;

    container = t.addr & ~paddr_t'(longint'(outbound) - 1);
    line      = t.addr[PaddrWidth-1:LineOffsetWidth];
    data      = {8{$urandom()}};
    strb      = '0;
    for (int k = 0; k < outbound; k++) begin
      strb[5'((container+paddr_t'(k))%32)] = 1'b1;
    end
    if (legal && (kind == 3) && compare_hit) begin
      for (int k = 0; k < location; k++) begin
        paddr_t byte_addr;
        byte_addr = t.addr + paddr_t'(k);
        data[byte_addr[4:0]*8+:8] = ref_byte(byte_addr);
      end
    end
    t.wdata.push_back(data);
    t.wstrb.push_back(strb);
    for (int k = 0; k < location; k++) begin
      t.add_foot(t.addr + paddr_t'(k));
    end

    if (!legal || err_line(line)) begin
      t.exp_bresp = AxiRespSlvErr;
      if (t.has_r) begin
        t.exp_rdata.push_back('0);
        t.exp_rlanes.push_back('0);
        t.exp_rresp.push_back(AxiRespSlvErr);
      end
      return;
    end

    old_line = ref_line(line);
    operand  = '0;
    for (int k = 0; k < outbound; k++) begin
      paddr_t byte_addr;
      byte_addr = container + paddr_t'(k);
      operand[byte_addr[5:0]*8+:8] = data[byte_addr[4:0]*8+:8];
    end
    ref_mem[line] = atomic_apply(kind, int'(t.atop[2:0]), t.atop[3], int'(t.size),
                                 int'(t.addr[5:0]), old_line, operand);
    if (t.has_r) begin
      beat_t  rdata;
      lanes_t rlanes;
      rdata  = '0;
      rlanes = '0;
      for (int k = 0; k < location; k++) begin
        paddr_t byte_addr;
        byte_addr = t.addr + paddr_t'(k);
        rlanes[byte_addr[4:0]] = 1'b1;
        rdata[byte_addr[4:0]*8+:8] = old_line[byte_addr[5:0]*8+:8];
      end
      t.exp_rdata.push_back(rdata);
      t.exp_rlanes.push_back(rlanes);
      t.exp_rresp.push_back(AxiRespOkay);
    end
  endfunction

  function automatic bit conflicts(axi_txn t);
    foreach (outstanding[k]) begin
      if ((t.is_write || outstanding[k].is_write) && t.overlaps(outstanding[k])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Footprint of a transaction before its expectations are taken
  function automatic axi_txn probe_of(axi_txn t);
    axi_txn probe;
    paddr_t beats [$];
    probe          = new(0);
    probe.is_write = t.is_write;
    if (burst_legal(t)) begin
      beat_addresses(t.addr, int'(t.len), int'(t.size), t.burst, beats);
      foreach (beats[k]) begin
        lanes_t lanes;
        lanes = beat_lanes(beats[k], int'(t.size));
        for (int lane = 0; lane < AxiStrbWidth; lane++) begin
          if (lanes[lane]) begin
            probe.add_foot((beats[k] & ~paddr_t'(31)) + paddr_t'(lane));
          end
        end
      end
    end else if (t.is_atomic) begin
      for (int k = 0; k < 32; k++) begin
        probe.add_foot(t.addr + paddr_t'(k));
      end
    end
    return probe;
  endfunction

  // Takes the expectations and hands the transaction to the drivers
  function automatic void dispatch(axi_txn t);
    t.serial = serial_next;
    serial_next++;
    if (t.is_atomic) begin
      prepare_atomic(t, t.compare_hit);
    end else if (t.is_write) begin
      prepare_write(t, t.full_strobes);
    end else begin
      prepare_read(t);
    end
    outstanding.push_back(t);
    if (t.has_r) begin
      r_expect[t.id].push_back(t);
    end
    if (t.has_b) begin
      b_expect[t.id].push_back(t);
    end
    if (t.is_write) begin
      aw_queue.push_back(t);
      foreach (t.wdata[k]) begin
        w_data_q.push_back(t.wdata[k]);
        w_strb_q.push_back(t.wstrb[k]);
        w_last_q.push_back(k == t.wdata.size() - 1);
      end
    end else begin
      ar_queue.push_back(t);
    end
  endfunction

  axi_txn pending[$];

  function automatic void issue(axi_txn t, bit full_strobes = 1'b0, bit compare_hit = 1'b0);
    t.full_strobes = full_strobes;
    t.compare_hit  = compare_hit;
    pending.push_back(t);
  endfunction

  // A transaction waits, in order, until no outstanding one overlaps it
  always @(posedge clk) begin
    while ((pending.size() > 0) && (outstanding.size() < 48) &&
           !conflicts(probe_of(pending[0]))) begin dispatch(pending.pop_front());
        end
  end

  function automatic axi_txn make_txn(bit is_write, axi_id_t id, paddr_t addr, int len, int size,
                                      axi_burst_e burst);
    axi_txn t;
    t          = new(0);
    t.is_write = is_write;
    t.id       = id;
    t.addr     = addr;
    t.len      = 8'(len);
    t.size     = 3'(size);
    t.burst    = burst;
    t.cache    = 4'($urandom());
    t.lock     = 1'b0;
    t.atop     = '0;
    return t;
  endfunction

  function automatic axi_txn make_atomic(axi_id_t id, paddr_t addr, int size, logic [5:0] atop);
    axi_txn t;
    t           = make_txn(1'b1, id, addr, 0, size, AxiBurstIncr);
    t.is_atomic = 1'b1;
    t.atop      = atop;
    return t;
  endfunction

  longint last_progress;

  function automatic void dump_state();
    foreach (outstanding[k]) begin
      $display("  outstanding %s r_seen=%0d r_done=%0d b_done=%0d", outstanding[k].describe(),
               outstanding[k].r_seen, outstanding[k].r_done, outstanding[k].b_done);
    end
    for (int e = 0; e < PortOutstanding; e++) begin
      if (dut.u_table.ent_q[e].state != 0) begin
        $display(
            "  entry %0d state %0d kind %0d addr %0h replay %0d line_wait %0d/%0d r_wait %0d/%0d b_wait %0d/%0d slot %0d/%0d uses %0d%0d r_sent %0d b_sent %0d follow %0d head %0d split %0d",
            e, dut.u_table.ent_q[e].state, dut.u_table.ent_q[e].kind, dut.u_table.ent_q[e].addr,
            dut.u_table.ent_q[e].replay, dut.u_table.ent_q[e].line_wait,
            dut.u_table.ent_q[e].line_pred, dut.u_table.ent_q[e].r_wait,
            dut.u_table.ent_q[e].r_pred, dut.u_table.ent_q[e].b_wait, dut.u_table.ent_q[e].b_pred,
            dut.u_table.ent_q[e].has_slot, dut.u_table.ent_q[e].slot, dut.u_table.ent_q[e].uses_r,
            dut.u_table.ent_q[e].uses_b, dut.u_table.ent_q[e].r_sent, dut.u_table.ent_q[e].b_sent,
            dut.u_table.ent_q[e].follower, dut.u_table.ent_q[e].head_idx,
            dut.u_table.ent_q[e].split_done);
      end
    end
    $display("  slots free %b pres %0d", dut.u_table.u_slot.slot_free_q,
             dut.u_table.u_pick.pres_valid_q);
  endfunction

  always @(posedge clk) begin
    if ((outstanding.size() == 0) || !rst_n) begin
      last_progress <= now;
    end else if (now - last_progress > 20000) begin
      dump_state();
      $fatal(1, "no transaction finished for 20000 cycles");
    end
  end

  function automatic void retire(axi_txn t);
    last_progress = now;
    foreach (outstanding[k]) begin
      if (outstanding[k] == t) begin
        outstanding.delete(k);
        txns_done++;
        return;
      end
    end
  endfunction

  // ===========================================================================
  // AXI master drivers
  // ===========================================================================
  axi_txn ar_cur;
  axi_txn aw_cur;
  int     ar_gap;
  int     aw_gap;
  int     w_gap;

  function automatic int random_gap();
    return ($urandom_range(99) < valid_gap_pct) ? $urandom_range(6, 1) : 0;
  endfunction

  always @(posedge clk) begin
    if (eng_arvalid && eng_arready) begin
      ar_cur.ar_cycle = now;
      eng_arvalid <= 1'b0;
      ar_cur = null;
      ar_gap = random_gap();
    end
    if ((ar_cur == null) && (ar_queue.size() > 0)) begin
      if (ar_gap > 0) begin
        ar_gap--;
      end else begin
        ar_cur = ar_queue.pop_front();
        eng_ar.id    <= ar_cur.id;
        eng_ar.addr  <= ar_cur.addr;
        eng_ar.len   <= ar_cur.len;
        eng_ar.size  <= ar_cur.size;
        eng_ar.burst <= ar_cur.burst;
        eng_ar.lock  <= ar_cur.lock;
        eng_ar.cache <= ar_cur.cache;
        eng_ar.prot  <= 3'($urandom());
        eng_arvalid  <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (eng_awvalid && eng_awready) begin
      aw_cur.aw_cycle = now;
      eng_awvalid <= 1'b0;
      aw_cur = null;
      aw_gap = random_gap();
    end
    if ((aw_cur == null) && (aw_queue.size() > 0)) begin
      if (aw_gap > 0) begin
        aw_gap--;
      end else begin
        aw_cur = aw_queue.pop_front();
        eng_aw.id    <= aw_cur.id;
        eng_aw.addr  <= aw_cur.addr;
        eng_aw.len   <= aw_cur.len;
        eng_aw.size  <= aw_cur.size;
        eng_aw.burst <= aw_cur.burst;
        eng_aw.lock  <= aw_cur.lock;
        eng_aw.cache <= aw_cur.cache;
        eng_aw.prot  <= 3'($urandom());
        eng_aw.atop  <= aw_cur.atop;
        eng_awvalid  <= 1'b1;
      end
    end
  end

  // W beats may lead their AW, as AXI allows
  always @(posedge clk) begin
    if (eng_wvalid && eng_wready) begin
      eng_wvalid <= 1'b0;
      w_gap = random_gap();
    end
    if ((!eng_wvalid || eng_wready) && (w_data_q.size() > 0)) begin
      if (w_gap > 0) begin
        w_gap--;
      end else begin
        eng_w.data <= w_data_q.pop_front();
        eng_w.strb <= w_strb_q.pop_front();
        eng_w.last <= w_last_q.pop_front();
        eng_wvalid <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    unique case (rready_mode)
      0:       eng_rready <= 1'b0;
      1:       eng_rready <= ($urandom_range(99) < rready_pct);
      // RREADY low for the first r_hold_limit cycles of RVALID, then high
      3: begin
        if (eng_rvalid && !eng_rready) begin
          r_hold_count++;
        end
        eng_rready <= (r_hold_count >= r_hold_limit);
      end
      default: eng_rready <= 1'b1;
    endcase
    eng_bready <= ($urandom_range(99) < bready_pct);
  end

  // ===========================================================================
  // Response checks
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n && (eng_arready || eng_awready || eng_wready)) begin
      $fatal(1, "ready asserted during reset");
    end
    if (rst_n && eng_rvalid && eng_rready) begin
      axi_txn t;
      int     beat;
      if (r_expect[eng_r.id].size() == 0) begin
        $fatal(1, "unexpected R beat id %0h", eng_r.id);
      end
      t    = r_expect[eng_r.id][0];
      beat = int'(t.r_seen);
      if (eng_r.resp != t.exp_rresp[beat]) begin
        $fatal(1, "R resp %0d, expected %0d, beat %0d of %s", eng_r.resp, t.exp_rresp[beat], beat,
               t.describe());
      end
      for (int lane = 0; lane < AxiStrbWidth; lane++) begin
        if (t.exp_rlanes[beat][lane] && (eng_r.data[lane*8+:8] !== t.exp_rdata[beat][lane*8+:8])) begin
          $fatal(1, "R data lane %0d %0h, expected %0h, beat %0d of %s", lane,
                 eng_r.data[lane*8+:8], t.exp_rdata[beat][lane*8+:8], beat, t.describe());
        end
      end
      if (eng_r.last != (beat == t.exp_rresp.size() - 1)) begin
        $fatal(1, "RLAST %0d at beat %0d of %s", eng_r.last, beat, t.describe());
      end
      if (t.first_r_cycle < 0) begin
        t.first_r_cycle = now;
      end
      t.r_seen++;
      if (eng_r.last) begin
        t.r_done       = 1'b1;
        t.last_r_cycle = now;
        void'(r_expect[eng_r.id].pop_front());
        if (t.finished()) begin
          retire(t);
        end
      end
    end
    if (rst_n && eng_bvalid && eng_bready) begin
      axi_txn t;
      if (b_expect[eng_b.id].size() == 0) begin
        $fatal(1, "unexpected B id %0h", eng_b.id);
      end
      t = b_expect[eng_b.id].pop_front();
      if (eng_b.resp != t.exp_bresp) begin
        $fatal(1, "B resp %0d, expected %0d, %s", eng_b.resp, t.exp_bresp, t.describe());
      end
      t.b_done = 1'b1;
      if (t.finished()) begin
        retire(t);
      end
    end
  end

  // ===========================================================================
  // Behavioural model of arbiter, tag, data and tracker pipeline
  // ===========================================================================
  model_ev  sched        [longint]     [$];
  bit       wake_busy    [longint];
  bit       mcpl_busy    [longint];
  bit       rel_busy     [longint];
  bit       evict_busy   [longint];
  int       inflight     [line_addr_t];
  trk_idx_t replay_due   [int];
  // replays whose tracker took a snoop park up to their wake
  bit       urge_due     [int];
  longint   late_parks_sent;
  longint   late_parks_checked;
  park_rec  parked       [int];
  bit       want_both    [int];
  bit       trk_used     [int];
  pipe_op   mcpl_op;
  // return slot credits the tracker model holds, and their use this cycle
  int       credit_count;
  bit       credit_reserve;
  int       credit_reserve_slot;
  bit       credit_used_general;
  bit       credit_used_reserve;
  longint   mcpl_refused;
  longint   outcomes_seen[  outcome_e];
  // merged requests woken by tracker, and how each one ended
  int       merge_slot   [int];
  bit       merge_read   [int];
  longint   merge_woken;
  longint   merge_backs;
  longint   merge_sent_back;
  // owned requests sent back by the release of their line
  longint   owned_released;
  // accepted line requests per line, and the slot of the last one
  int       line_accepts [line_addr_t];
  int       accept_slot  [line_addr_t];
  // cycles from a set park without a release to the next presentation
  longint   park_reentry [$];

  function automatic void post(longint at, model_ev ev);
    sched[at].push_back(ev);
  endfunction

  function automatic longint free_cycle(ref bit busy[longint], input longint from);
    longint at;
    at = from;
    while (busy.exists(
        at
    )) begin
      at++;
    end
    busy[at] = 1'b1;
    return at;
  endfunction

  function automatic longint free_rel_cycle(int bank, longint from);
    longint at;
    at = from;
    while (rel_busy.exists(
        at * NumBanks + longint'(bank)
    )) begin
      at++;
    end
    rel_busy[at*NumBanks+longint'(bank)] = 1'b1;
    return at;
  endfunction

  function automatic trk_idx_t take_trk();
    int trk;
    do begin
      trk = $urandom_range(MaxTrackers - 1);
    end while (trk_used.exists(
        trk
    ));
    trk_used[trk] = 1'b1;
    return trk_idx_t'(trk);
  endfunction

  function automatic void post_release(trk_idx_t trk, int bank, longint from);
    model_ev ev;
    ev      = new();
    ev.kind = EvRelease;
    ev.trk  = trk;
    ev.bank = bank;
    post(free_rel_cycle(bank, from), ev);
  endfunction

  function automatic void slot_finished(pipe_op op);
    inflight.delete(op.req.addr);
    want_both.delete(int'(op.req.slot));
    replay_due.delete(int'(op.req.slot));
    urge_due.delete(int'(op.req.slot));
  endfunction

  function automatic void on_accept(longint cycle);
    pipe_op  op;
    model_ev ev;
    int      slot;
    op              = new();
    op.req          = port_arb_req;
    op.wdata        = port_arb_req_wdata;
    op.wstrb        = port_arb_req_wstrb;
    op.accept_cycle = cycle;
    slot            = int'(op.req.slot);

    if (inflight.exists(op.req.addr) && (inflight[op.req.addr] != slot)) begin
      $fatal(1, "two requests in flight for line %0h (slots %0d, %0d)", op.req.addr,
             inflight[op.req.addr], slot);
    end
    inflight[op.req.addr] = slot;
    accept_slot[op.req.addr] = slot;
    if (line_accepts.exists(op.req.addr)) begin
      line_accepts[op.req.addr]++;
    end else begin
      line_accepts[op.req.addr] = 1;
    end
    if (op.req.replay && (op.req.kind == OpAtomic) && (urgent_accept_cycle < 0)) begin
      urgent_accept_cycle = cycle;
    end
    if (op.req.replay) begin
      if (!replay_due.exists(slot) || (replay_due[slot] != op.req.trk)) begin
        $fatal(1, "replay without wake, slot %0d", slot);
      end
      if (urge_due.exists(slot)) begin
        if (!op.req.urgent) begin
          $fatal(1,
                 "replay of slot %0d for tracker %0d presented without urgent after a snoop park",
                 slot, op.req.trk);
        end
        urge_due.delete(slot);
        late_parks_checked++;
      end
    end else if (replay_due.exists(slot)) begin
      $fatal(1, "slot %0d woken for replay but presented as new", slot);
    end
    if (parked.exists(slot)) begin
      park_rec rec;
      rec = parked[slot];
      if (!rec.released && !((rec.kind == ParkBySet) && (cycle - rec.since >= longint'(ParkSetWait)))) begin
        $fatal(1, "parked slot %0d presented before its release", slot);
      end
      if ((rec.kind == ParkBySet) && !rec.released && park_set_quiet) begin
        park_reentry.push_back(cycle - rec.since);
      end
      parked.delete(slot);
    end
    if (want_both.exists(slot) && !op.req.both_groups) begin
      $fatal(1, "slot %0d retried without both groups", slot);
    end
    if ((op.req.kind == OpWrite) && (op.req.full != (&op.wstrb))) begin
      $fatal(1, "full flag %0d with strobes %0h", op.req.full, op.wstrb);
    end
    if ((op.req.kind == OpAtomic) && (op.wstrb == '0)) begin
      $fatal(1, "atomic without operand strobes");
    end
    ev      = new();
    ev.kind = EvOutcome;
    ev.op   = op;
    post(cycle + 4, ev);
  endfunction

  function automatic outcome_e choose_outcome(pipe_op op, output int action, output int delay);
    int pick;
    action = $urandom_range(99);
    delay  = $urandom_range(120, 5);
    if (op.req.replay) begin
      return ($urandom_range(9) == 0) ? OutRetry : OutDone;
    end
    if (forced_outcome.size() > 0) begin
      action = forced_action.pop_front();
      delay  = forced_delay.pop_front();
      return forced_outcome.pop_front();
    end
    if (hits_only) begin
      return OutDone;
    end
    pick = $urandom_range(99);
    if (pick < 45) return OutDone;
    if (pick < 65) return OutOwned;
    if (pick < 72) return OutParkTrk;
    if (pick < 77) return OutParkEvict;
    if (pick < 83) return OutParkSet;
    if (pick < 86) return OutParkFlush;
    if (pick < 96) return OutRetry;
    return err_line(op.req.addr) ? OutError : OutDone;
  endfunction

  // Memory effect of a request performed now; returns the completion line
  function automatic line_data_t perform(pipe_op op, output axi_resp_e resp);
    line_data_t line;
    resp = AxiRespOkay;
    if (err_line(op.req.addr)) begin
      resp = AxiRespSlvErr;
      return '1;
    end
    line = model_line(op.req.addr);
    unique case (op.req.kind)
      OpWrite: begin
        line_data_t updated;
        updated = line;
        for (int k = 0; k < LineBytes; k++) begin
          if (op.wstrb[k]) begin
            updated[k*8+:8] = op.wdata[k*8+:8];
          end
        end
        model_mem[op.req.addr] = updated;
      end
      OpAtomic: begin
        model_mem[op.req.addr] = atomic_apply(
            int'(op.req.amo.kind),
            int'(op.req.amo.func),
            op.req.amo.big_endian,
            int'(op.req.amo.size),
            int'(op.req.amo.offset),
            line,
            op.wdata
        );
      end
      default: ;
    endcase
    return line;
  endfunction

  outcome_t       out_next       [NumBanks];
  port_cpl_t      cpl_next       [NumBanks];
  line_data_t     line_next      [NumBanks];
  trk_release_t   rel_next       [NumBanks];
  port_cpl_t      mcpl_next;
  line_data_t     mcpl_line_next;
  trk_wake_t      wake_next;
  merge_wake_t    merge_next;
  evict_release_t evict_next;
  logic           flush_next;
  longint         flush_last = -10;

  function automatic void emit_outcome(model_ev ev, longint cycle);
    pipe_op   op;
    outcome_e kind;
    int       action;
    int       delay;
    int       bank;
    int       slot;
    trk_idx_t trk;
    op   = ev.op;
    bank = int'(op.req.addr[BankWidth-1:0]);
    slot = int'(op.req.slot);
    kind = choose_outcome(op, action, delay);
    if ((kind == OutError) && !err_line(op.req.addr)) begin
      kind = OutDone;
    end
    // A flush outcome just after the done pulse would belong to a flush that
    // has already ended
    if ((kind == OutParkFlush) && (cycle - flush_last inside {[1 : 2]})) begin
      kind = OutRetry;
    end
    trk = '0;
    if (outcomes_seen.exists(kind)) begin
      outcomes_seen[kind]++;
    end else begin
      outcomes_seen[kind] = 1;
    end

    unique case (kind)
      OutDone: begin
        model_ev   cpl;
        axi_resp_e resp;
        cpl = new();
        cpl.kind = EvCpl;
        cpl.bank = bank;
        cpl.line = perform(op, resp);
        cpl.cpl = '{
            valid: 1'b1,
            port: port_idx_t'(PortIndex),
            slot: op.req.slot,
            resp: resp,
            has_data: (op.req.kind != OpWrite)
        };
        post(cycle + 3, cpl);
        slot_finished(op);
      end
      OutError: slot_finished(op);
      OutOwned: begin
        model_ev act;
        trk      = take_trk();
        act      = new();
        act.op   = op;
        act.trk  = trk;
        act.bank = bank;
        if (err_line(
                op.req.addr
            ) || ((op.req.kind != OpAtomic) && (action >= 40) && (action < 70))) begin
          act.kind = EvMcpl;
          post(free_cycle(mcpl_busy, cycle + longint'(delay)), act);
        end else begin
          act.kind  = EvWake;
          act.retry = (action >= 70) || ((op.req.kind == OpAtomic) && (action >= 40));
          // A third of the owned requests are merged into a tracker and woken
          // by it, and some are still owned when their tracker releases the line
          if (($urandom_range(2) == 0) && !urgent_wakes) begin
            act.kind = EvMergeWake;
          end
          if (($urandom_range(7) == 0) && !urgent_wakes) begin
            act.kind = EvOwnedRelease;
            post(free_rel_cycle(bank, cycle + longint'(delay)), act);
          end else begin
            longint at;
            at = free_cycle(wake_busy, cycle + longint'(delay));
            post(at, act);
            // Snoop park on the tracker in the wake cycle or up to two cycles before
            if (late_parks && !act.retry &&
                ((act.kind == EvMergeWake) || (op.req.kind != OpRead))) begin
              model_ev park;
              park      = new();
              park.kind = EvSnoopPark;
              park.op   = op;
              park.trk  = trk;
              park.bank = bank;
              post(at - longint'($urandom_range(2)), park);
            end
          end
        end
      end
      OutParkTrk: begin
        park_rec rec;
        rec          = new();
        rec.kind     = ParkByTrk;
        trk          = trk_idx_t'($urandom_range(MaxTrackers - 1));
        rec.trk      = trk;
        rec.bank     = bank;
        rec.released = 1'b0;
        rec.since    = cycle;
        parked[slot] = rec;
        post_release(trk, bank, cycle + longint'($urandom_range(40)));
      end
      OutParkEvict, OutParkSet, OutParkFlush: begin
        park_rec rec;
        model_ev rel;
        rec          = new();
        rec.bank     = bank;
        rec.released = 1'b0;
        rec.since    = cycle;
        rel          = new();
        if (kind == OutParkEvict) begin
          rec.kind = ParkByEvict;
          rel.kind = EvEvict;
          post(free_cycle(evict_busy, cycle + longint'($urandom_range(40))), rel);
        end else if (kind == OutParkFlush) begin
          rec.kind = ParkByFlush;
          rel.kind = EvFlush;
          post(cycle + longint'($urandom_range(40)), rel);
        end else begin
          rec.kind = ParkBySet;
          if (($urandom_range(1) == 0) && !park_set_quiet) begin
            post_release(trk_idx_t'($urandom_range(MaxTrackers - 1)), bank,
                         cycle + longint'($urandom_range(30)));
          end
        end
        parked[slot] = rec;
      end
      OutRetry: begin
        if ($urandom_range(1) == 0) begin
          want_both[slot] = 1'b1;
        end
      end
      default:  ;
    endcase

    // an unserved read replay comes back as a new request, unless it only
    // tries both way groups
    if ((op.req.kind == OpRead) && op.req.replay && !(kind inside {OutDone, OutOwned}) &&
        !((kind == OutRetry) && want_both.exists(
            slot
        ))) begin
      replay_due.delete(slot);
    end

    out_next[bank] = '0;
    out_next[bank].valid = 1'b1;
    out_next[bank].src = SrcPort;
    out_next[bank].kind = op.req.kind;
    out_next[bank].outcome = kind;
    out_next[bank].port = port_idx_t'(PortIndex);
    out_next[bank].slot = op.req.slot;
    out_next[bank].addr = op.req.addr;
    out_next[bank].trk = (kind == OutOwned) ? trk : (kind == OutParkTrk) ? parked[slot].trk : '0;
    out_next[bank].retry_both_groups = want_both.exists(slot) && (kind == OutRetry);
  endfunction

  function automatic void emit_release(model_ev ev);
    rel_next[ev.bank] = '{valid: 1'b1, trk: ev.trk, addr: '0};
    foreach (parked[slot]) begin
      if (((parked[slot].kind == ParkByTrk) && (parked[slot].trk == ev.trk)) ||
          ((parked[slot].kind == ParkBySet) && (parked[slot].bank == ev.bank))) begin
        parked[slot].released = 1'b1;
      end
    end
  endfunction

  function automatic void emit_event(model_ev ev, longint cycle);
    unique case (ev.kind)
      EvOutcome: emit_outcome(ev, cycle);
      EvCpl: begin
        cpl_next[ev.bank]  = ev.cpl;
        line_next[ev.bank] = ev.line;
      end
      EvRelease: emit_release(ev);
      EvEvict: begin
        evict_next = '{valid: 1'b1, evict: evict_idx_t'($urandom())};
        foreach (parked[slot]) begin
          if (parked[slot].kind == ParkByEvict) begin
            parked[slot].released = 1'b1;
          end
        end
      end
      EvFlush: begin
        flush_next = 1'b1;
        flush_last = cycle;
        foreach (parked[slot]) begin
          if (parked[slot].kind == ParkByFlush) begin
            parked[slot].released = 1'b1;
          end
        end
      end
      EvWake: begin
        wake_next = '{
            valid: 1'b1,
            port: port_idx_t'(PortIndex),
            slot: ev.op.req.slot,
            trk: ev.trk,
            retry: ev.retry,
            urgent: !ev.retry && !late_parks && (urgent_wakes || ($urandom_range(3) == 0))
        };
        if (urgent_wakes) begin
          urgent_wake_cycle = cycle;
          urgent_free_slots = $countones(dut.u_table.u_slot.slot_free_q);
        end
        if (!ev.retry) begin
          replay_due[int'(ev.op.req.slot)] = ev.trk;
        end
        trk_used.delete(int'(ev.trk));
        post_release(ev.trk, ev.bank, cycle);
      end
      EvMergeWake: begin
        merge_next = '{
            valid: 1'b1,
            trk: ev.trk,
            ports: (MaxPorts'(1) << PortIndex) | MaxPorts'($urandom()),
            retry: ev.retry
        };
        if (!ev.retry) begin
          replay_due[int'(ev.op.req.slot)] = ev.trk;
          merge_woken++;
        end else begin
          merge_sent_back++;
        end
        merge_slot[int'(ev.trk)] = int'(ev.op.req.slot);
        merge_read[int'(ev.trk)] = (ev.op.req.kind == OpRead);
        post_release(ev.trk, ev.bank, cycle);
      end
      EvSnoopPark: begin
        if (!out_next[ev.bank].valid) begin
          out_next[ev.bank]         = '0;
          out_next[ev.bank].valid   = 1'b1;
          out_next[ev.bank].src     = SrcSnoop;
          out_next[ev.bank].kind    = OpSnoop;
          out_next[ev.bank].outcome = OutParkTrk;
          out_next[ev.bank].trk     = ev.trk;
          out_next[ev.bank].addr    = ev.op.req.addr;
          urge_due[int'(ev.op.req.slot)] = 1'b1;
          late_parks_sent++;
        end
      end
      EvOwnedRelease: begin
        emit_release(ev);
        rel_next[ev.bank].addr = ev.op.req.addr;
        trk_used.delete(int'(ev.trk));
        owned_released++;
      end
      EvMcpl: begin
        axi_resp_e resp;
        if ((ev.op.req.kind == OpRead) && !credit_take(int'(ev.op.req.slot))) begin
          // Without a credit the data is dropped and the read goes back
          model_ev retry;
          retry       = new();
          retry.kind  = EvWake;
          retry.op    = ev.op;
          retry.retry = 1'b1;
          retry.trk   = take_trk();
          retry.bank  = int'(ev.op.req.addr[BankWidth-1:0]);
          post(free_cycle(wake_busy, cycle + 2), retry);
          mcpl_refused++;
        end else begin
          mcpl_line_next = perform(ev.op, resp);
          mcpl_next = '{
              valid: 1'b1,
              port: port_idx_t'(PortIndex),
              slot: ev.op.req.slot,
              resp: resp,
              has_data: (ev.op.req.kind != OpWrite)
          };
          mcpl_op = ev.op;
        end
        trk_used.delete(int'(ev.trk));
        post_release(ev.trk, ev.bank, cycle);
      end
      default:   ;
    endcase
  endfunction

  // A read completion needs a credit: the reserve one when it names the slot,
  // a general one otherwise
  function automatic bit credit_take(int slot);
    if (credit_reserve && (credit_reserve_slot == slot)) begin
      credit_used_reserve = 1'b1;
      return 1'b1;
    end
    if (credit_count > 0) begin
      credit_used_general = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Credits of the cycle just ended, applied as the tracker side applies them
  function automatic void credit_update();
    if (port_mshr_cpl_credit.recall && port_mshr_cpl_credit.grant) begin
      $fatal(1, "credit granted and recalled in one cycle");
    end
    if (port_mshr_cpl_credit.recall && (credit_count > int'(credit_used_general))) begin
      credit_count--;
    end
    credit_count += int'(port_mshr_cpl_credit.grant) - int'(credit_used_general);
    if (credit_count > int'(CplCreditMax)) begin
      $fatal(1, "%0d return slot credits held", credit_count);
    end
    if (credit_used_reserve || port_mshr_cpl_credit.reserve_recall) begin
      credit_reserve = 1'b0;
    end
    if (port_mshr_cpl_credit.reserve_grant) begin
      if (credit_reserve) begin
        $fatal(1, "reserve credit granted while one is held");
      end
      credit_reserve      = 1'b1;
      credit_reserve_slot = int'(port_mshr_cpl_credit.reserve_slot);
    end
    credit_used_general = 1'b0;
    credit_used_reserve = 1'b0;
  endfunction

  // Traffic of other ports and snoops on the shared buses
  function automatic void add_noise();
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (!out_next[bank].valid && ($urandom_range(9) == 0)) begin
        out_next[bank]         = '0;
        out_next[bank].valid   = 1'b1;
        out_next[bank].src     = ($urandom_range(1) == 0) ? SrcSnoop : SrcPort;
        out_next[bank].port    = port_idx_t'((PortIndex + 1 + $urandom_range(6)) % 8);
        out_next[bank].slot    = port_slot_t'($urandom());
        out_next[bank].outcome = OutDone;
      end
      if (!cpl_next[bank].valid && ($urandom_range(9) == 0)) begin
        cpl_next[bank]       = '0;
        cpl_next[bank].valid = 1'b1;
        cpl_next[bank].port  = port_idx_t'((PortIndex + 1 + $urandom_range(6)) % 8);
        cpl_next[bank].slot  = port_slot_t'($urandom());
        line_next[bank]      = {16{$urandom()}};
      end
    end
    if (!wake_next.valid && ($urandom_range(19) == 0)) begin
      wake_next = '{
          valid: 1'b1,
          port: port_idx_t'((PortIndex + 1 + $urandom_range(6)) % 8),
          slot: port_slot_t'($urandom()),
          trk: trk_idx_t'($urandom()),
          retry: 1'b0,
          urgent: 1'($urandom())
      };
    end
    if (!merge_next.valid && ($urandom_range(19) == 0)) begin
      merge_next = '{
          valid: 1'b1,
          trk: trk_idx_t'($urandom()),
          ports: MaxPorts'($urandom()) & ~(MaxPorts'(1) << PortIndex),
          retry: 1'($urandom())
      };
    end
    if (!mcpl_next.valid && ($urandom_range(19) == 0)) begin
      mcpl_next = '{
          valid: 1'b1,
          port: port_idx_t'((PortIndex + 1 + $urandom_range(6)) % 8),
          slot: port_slot_t'($urandom()),
          resp: AxiRespOkay,
          has_data: 1'b1
      };
    end
  endfunction

  function automatic void model_reset();
    sched.delete();
    wake_busy.delete();
    mcpl_busy.delete();
    rel_busy.delete();
    evict_busy.delete();
    inflight.delete();
    replay_due.delete();
    urge_due.delete();
    parked.delete();
    want_both.delete();
    trk_used.delete();
    merge_slot.delete();
    merge_read.delete();
    mcpl_op = null;
    credit_count = 0;
    credit_reserve = 1'b0;
    credit_reserve_slot = 0;
    credit_used_general = 1'b0;
    credit_used_reserve = 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      arb_port_req_ready  <= 1'b0;
      mshr_port_cpl       <= '0;
      mshr_port_wake      <= '0;
      mshr_port_merge_wake <= '0;
      evict_rel           <= '0;
      csr_port_flush_done <= 1'b0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        tag_outcome_t3[bank]   <= '0;
        data_port_cpl_d4[bank] <= '0;
        mshr_rel_trk[bank]     <= '0;
      end
    end else begin
      // Observations of the cycle just ended. A woken read without a return
      // slot goes back as a new request; a write never does.
      if (port_mshr_back.valid) begin
        int trk;
        trk = int'(port_mshr_back.trk);
        if (!merge_slot.exists(trk) || !merge_read[trk]) begin
          $fatal(1, "back for tracker %0d that woke no read here", trk);
        end
        replay_due.delete(merge_slot[trk]);
        urge_due.delete(merge_slot[trk]);
        merge_backs++;
      end
      if (mshr_port_merge_wake.valid && mshr_port_merge_wake.ports[PortIndex]) begin
        trk_used.delete(int'(mshr_port_merge_wake.trk));
      end
      if (port_arb_req_valid && arb_port_req_ready) begin
        on_accept(now);
      end
      if (mcpl_op != null) begin
        slot_finished(mcpl_op);
        mcpl_op = null;
      end
      credit_update();

      // Drives of the next cycle
      for (int bank = 0; bank < NumBanks; bank++) begin
        out_next[bank]  = '0;
        cpl_next[bank]  = '0;
        line_next[bank] = {16{$urandom()}};
        rel_next[bank]  = '0;
      end
      mcpl_next      = '0;
      mcpl_line_next = {16{$urandom()}};
      wake_next      = '0;
      merge_next     = '0;
      evict_next     = '0;
      flush_next     = 1'b0;
      // Outcomes before releases, so a same-cycle release counts for a new park;
      // events may post further events for this same cycle
      if (sched.exists(now + 1)) begin
        model_ev events[$];
        model_ev later [$];
        events = sched[now+1];
        sched.delete(now + 1);
        foreach (events[k]) begin
          if (events[k].kind == EvOutcome) begin
            emit_event(events[k], now + 1);
          end else begin
            later.push_back(events[k]);
          end
        end
        while ((later.size() > 0) || sched.exists(
            now + 1
        )) begin
          if (sched.exists(now + 1)) begin
            foreach (sched[now+1][k]) begin
              later.push_back(sched[now+1][k]);
            end
            sched.delete(now + 1);
          end
          emit_event(later.pop_front(), now + 1);
        end
      end
      if (noise_on) begin
        add_noise();
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        tag_outcome_t3[bank]    <= out_next[bank];
        data_port_cpl_d4[bank]  <= cpl_next[bank];
        data_port_line_d4[bank] <= line_next[bank];
        mshr_rel_trk[bank]      <= rel_next[bank];
      end
      mshr_port_cpl       <= mcpl_next;
      mshr_port_cpl_line  <= mcpl_line_next;
      mshr_port_wake      <= wake_next;
      mshr_port_merge_wake <= merge_next;
      evict_rel           <= evict_next;
      csr_port_flush_done <= flush_next;
      arb_port_req_ready  <= ($urandom_range(99) < arb_ready_pct);
    end
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================
  task automatic wait_all(string what, longint limit = 100000);
    longint start;
    start = now;
    while ((outstanding.size() > 0) || (pending.size() > 0) || (ar_queue.size() > 0) ||
           (aw_queue.size() > 0)) begin
      @(posedge clk);
      if (now - start > limit) begin
        foreach (outstanding[k]) begin
          $display("  outstanding %s r_seen=%0d", outstanding[k].describe(), outstanding[k].r_seen);
        end
        $fatal(1, "%s: no progress after %0d cycles", what, limit);
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic default_controls();
    arb_ready_pct = 70;
    rready_mode   = 1;
    rready_pct    = 70;
    bready_pct    = 70;
    valid_gap_pct = 30;
    hits_only     = 1'b0;
    noise_on      = 1'b1;
    park_set_quiet = 1'b0;
    urgent_wakes  = 1'b0;
    late_parks    = 1'b0;
  endtask

  task automatic wait_accepted(line_addr_t line, string what);
    for (int waited = 0; accept_slot.exists(line) == 0; waited++) begin
      if (waited > 400) begin
        $fatal(1, "%s: no line request of %0h accepted", what, line);
      end
      @(negedge clk);
    end
  endtask

  function automatic void force_next(outcome_e kind, int action, int delay);
    forced_outcome.push_back(kind);
    forced_action.push_back(action);
    forced_delay.push_back(delay);
  endfunction

  localparam paddr_t BaseLow = 52'h0_0000_0004_0000;
  localparam paddr_t BaseHigh = 52'hA_5A5A_5A5A_0000;

  task automatic directed_reset_read();
    axi_txn t;
    // The read is presented while reset is asserted and in the first cycle after it
    t = make_txn(1'b0, 8'h11, BaseLow + 52'h40, 0, 5, AxiBurstIncr);
    issue(t);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_all("read after reset");
    $display("read presented in the first cycle after reset: done");
  endtask

  task automatic directed_latency();
    axi_txn t;
    int     latency;
    hits_only     = 1'b1;
    arb_ready_pct = 100;
    rready_mode   = 2;
    noise_on      = 1'b0;
    valid_gap_pct = 0;
    repeat (10) @(posedge clk);
    t = make_txn(1'b0, 8'h05, BaseLow + 52'h1C0, 0, 5, AxiBurstIncr);
    issue(t);
    wait_all("latency");
    latency = int'(t.first_r_cycle - t.ar_cycle);
    $display("idle read hit latency: %0d cycles (AR handshake to first R valid, limit %0d)",
             latency, LatencyLimit);
    if (latency > LatencyLimit) begin
      $fatal(1, "idle read hit latency %0d exceeds %0d", latency, LatencyLimit);
    end
    default_controls();
  endtask

  task automatic directed_dr04(bit use_completion);
    axi_txn t;
    longint refused;
    // First line of an 8-line burst misses; the engine holds RREADY low
    refused = mcpl_refused;
    force_next(OutOwned, use_completion ? 50 : 0, 30);
    for (int k = 0; k < 7; k++) begin
      force_next(OutDone, 0, 0);
    end
    rready_mode = 0;
    t = make_txn(1'b0, 8'h21, BaseLow + 52'h800, 15, 5, AxiBurstIncr);
    issue(t);
    t = make_txn(1'b0, 8'h22, BaseLow + 52'hC00, 3, 5, AxiBurstIncr);
    issue(t);
    repeat (600) @(posedge clk);
    rready_mode = 1;
    wait_all("DR-04 burst", 5000);
    forced_outcome.delete();
    forced_action.delete();
    forced_delay.delete();
    // The first line is owed next on R, so its completion finds the reserve
    if (mcpl_refused != refused) begin
      $fatal(1, "DR-04 completion of the oldest owed line went back without a slot");
    end
    $display("DR-04 burst with first-line miss and RREADY low: done (%s)",
             use_completion ? "completion" : "replay");
  endtask

  task automatic directed_id_order();
    axi_txn slow;
    axi_txn fast[4];
    longint fast_last;
    force_next(OutOwned, 0, 80);
    slow = make_txn(1'b0, 8'h31, BaseLow + 52'h1000, 0, 5, AxiBurstIncr);
    issue(slow);
    while (slow.ar_cycle < 0) begin
      @(posedge clk);
    end
    hits_only = 1'b1;
    for (int k = 0; k < 4; k++) begin
      fast[k] = make_txn(1'b0, 8'h32, BaseLow + 52'h1040 + paddr_t'(k * 64), 1, 5, AxiBurstIncr);
      issue(fast[k]);
    end
    wait_all("ID order");
    hits_only = 1'b0;
    fast_last = 0;
    foreach (fast[k]) begin
      if (fast[k].last_r_cycle > fast_last) begin
        fast_last = fast[k].last_r_cycle;
      end
    end
    if (fast_last >= slow.first_r_cycle) begin
      $fatal(1, "ID 32 reads did not pass the missing ID 31 read");
    end
    $display("per-ID order with two IDs: ID 32 completed at %0d before ID 31 at %0d", fast_last,
             slow.first_r_cycle);
  endtask

  task automatic directed_bursts();
    // Wrap bursts, one starting mid-line over four lines
    issue(make_txn(1'b0, 8'h41, BaseLow + 52'h2160, 7, 5, AxiBurstWrap));
    issue(make_txn(1'b1, 8'h42, BaseLow + 52'h2260, 7, 5, AxiBurstWrap), 1'b1);
    issue(make_txn(1'b0, 8'h41, BaseLow + 52'h2360, 7, 5, AxiBurstWrap));
    issue(make_txn(1'b0, 8'h41, BaseLow + 52'h2018, 3, 3, AxiBurstWrap));
    issue(make_txn(1'b1, 8'h42, BaseLow + 52'h2418, 3, 3, AxiBurstWrap));
    issue(make_txn(1'b0, 8'h43, BaseLow + 52'h252C, 15, 2, AxiBurstWrap));
    issue(make_txn(1'b1, 8'h44, BaseLow + 52'h2636, 15, 1, AxiBurstWrap));
    wait_all("wrap bursts");
    $display("wrap bursts: done");

    // Narrow and unaligned INCR bursts
    issue(make_txn(1'b1, 8'h51, BaseLow + 52'h31F3, 200, 0, AxiBurstIncr));
    issue(make_txn(1'b0, 8'h52, BaseLow + 52'h31F3, 200, 0, AxiBurstIncr));
    issue(make_txn(1'b1, 8'h51, BaseLow + 52'h3401, 40, 1, AxiBurstIncr));
    issue(make_txn(1'b0, 8'h52, BaseLow + 52'h3401, 40, 1, AxiBurstIncr));
    issue(make_txn(1'b1, 8'h53, BaseLow + 52'h3508, 9, 4, AxiBurstIncr), 1'b1);
    issue(make_txn(1'b0, 8'h54, BaseLow + 52'h3506, 9, 4, AxiBurstIncr));
    issue(make_txn(1'b0, 8'h55, BaseLow + 52'h3611, 6, 2, AxiBurstIncr));
    wait_all("narrow bursts");
    $display("narrow and unaligned bursts: done");

    // FIXED bursts and exclusive accesses
    issue(make_txn(1'b0, 8'h61, BaseLow + 52'h3700, 3, 5, AxiBurstFixed));
    issue(make_txn(1'b1, 8'h62, BaseLow + 52'h3740, 2, 3, AxiBurstFixed));
    begin
      axi_txn t;
      t      = make_txn(1'b0, 8'h63, BaseLow + 52'h3780, 1, 5, AxiBurstIncr);
      t.lock = 1'b1;
      issue(t);
      t      = make_txn(1'b1, 8'h64, BaseLow + 52'h37C0, 1, 5, AxiBurstIncr);
      t.lock = 1'b1;
      issue(t, 1'b1);
    end
    wait_all("FIXED and exclusive");
    $display("FIXED bursts (SLVERR) and exclusive accesses (OKAY, no effect): done");
  endtask

  // A WRAP that starts inside a line forms one line request per line it
  // touches, for writes and reads, over two and four lines
  task automatic directed_wrap_lines();
    paddr_t starts[4] = '{BaseLow + 52'h6020, BaseLow + 52'h60E0, BaseLow + 52'h6160,
                          BaseLow + 52'h6218};
    int     lens  [4] = '{3, 3, 7, 15};
    int     sizes [4] = '{5, 5, 5, 3};
    int     lines [4] = '{2, 2, 4, 2};
    hits_only = 1'b1;
    noise_on  = 1'b0;
    foreach (starts[k]) begin
      for (int write = 1; write >= 0; write--) begin
        axi_txn t;
        line_accepts.delete();
        t = make_txn(write[0], 8'h48, starts[k], lens[k], sizes[k], AxiBurstWrap);
        issue(t, write[0] && (k < 2));
        wait_all("WRAP from inside a line");
        if (line_accepts.size() != lines[k]) begin
          $fatal(1, "%s touched %0d lines, expected %0d", t.describe(), line_accepts.size(),
                 lines[k]);
        end
        foreach (line_accepts[line]) begin
          if (line_accepts[line] != 1) begin
            $fatal(1, "%s sent %0d line requests for line %0h", t.describe(), line_accepts[line],
                   line);
          end
        end
      end
    end
    default_controls();
    $display("WRAP bursts from inside a line, one line request per line: done");
  endtask

  task automatic directed_atomics();
    paddr_t base;
    base = BaseHigh + 52'h4000;
    issue(make_atomic(8'hA0, base + 52'h04, 2, 6'b01_0_000));
    issue(make_atomic(8'hA0, base + 52'h48, 3, 6'b01_1_100));
    issue(make_atomic(8'hA1, base + 52'h83, 0, 6'b10_0_010));
    issue(make_atomic(8'hA1, base + 52'hC2, 1, 6'b10_1_111));
    issue(make_atomic(8'hA1, base + 52'h108, 3, 6'b10_0_101));
    issue(make_atomic(8'hA2, base + 52'h150, 3, 6'b11_0000));
    issue(make_atomic(8'hA2, base + 52'h188, 4, 6'b11_0001), 1'b0, 1'b1);
    issue(make_atomic(8'hA2, base + 52'h1C8, 4, 6'b11_0001), 1'b0, 1'b0);
    issue(make_atomic(8'hA3, base + 52'h210, 5, 6'b11_0001), 1'b0, 1'b1);
    issue(make_atomic(8'hA3, base + 52'h240, 5, 6'b11_0001), 1'b0, 1'b1);
    issue(make_atomic(8'hA3, base + 52'h284, 3, 6'b10_0_000));
    issue(make_atomic(8'hA3, base + 52'h2C0, 4, 6'b10_0_000));
    issue(make_atomic(8'hA0, base + 52'h300, 1, 6'b00_0_011));
    wait_all("atomics");
    $display("atomics: AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare and illegal forms: done");
  endtask

  // An atomic that returns data is woken as urgent while the engine holds R
  // low and every other return slot holds a line. The atomic keeps the slot
  // of its first pick, so its replay is presented at once.
  task automatic directed_urgent_atomic();
    paddr_t base;
    int     waited;
    base                = BaseHigh + 52'h8000;
    arb_ready_pct       = 100;
    rready_mode         = 0;
    noise_on            = 1'b0;
    valid_gap_pct       = 0;
    urgent_wakes        = 1'b1;
    urgent_wake_cycle   = -1;
    urgent_accept_cycle = -1;
    force_next(OutOwned, 0, 80);
    for (int k = 0; k < 3; k++) begin
      force_next(OutDone, 0, 0);
    end
    // The forced outcomes go in the order of acceptance, and the atomic's W
    // beat can let a read pass it, so the reads follow its acceptance
    accept_slot.delete(line_addr_t'(base >> LineOffsetWidth));
    issue(make_atomic(8'hA4, base + 52'h08, 3, 6'b10_0_000));
    wait_accepted(line_addr_t'(base >> LineOffsetWidth), "urgent atomic");
    for (int k = 0; k < 3; k++) begin
      issue(make_txn(
            1'b0, axi_id_t'(32'hB0 + k), base + 52'h40 + paddr_t'(k * 64), 1, 5, AxiBurstIncr));
    end
    waited = 0;
    while ((urgent_accept_cycle < 0) && (waited < 400)) begin
      @(posedge clk);
      waited++;
    end
    if (urgent_wake_cycle < 0 || urgent_accept_cycle < 0) begin
      $fatal(1, "urgent atomic replay not presented with R held (wake at %0d)", urgent_wake_cycle);
    end
    if (urgent_free_slots != 0) begin
      $fatal(1, "urgent atomic: %0d return slots free at the wake, none expected",
             urgent_free_slots);
    end
    if (urgent_accept_cycle - urgent_wake_cycle > longint'(UrgentLimit)) begin
      $fatal(1, "urgent atomic replay taken %0d cycles after its wake, limit %0d",
             urgent_accept_cycle - urgent_wake_cycle, UrgentLimit);
    end
    $display("urgent atomic replay with R held and no free slot: taken %0d cycles after its wake",
             urgent_accept_cycle - urgent_wake_cycle);
    urgent_wakes = 1'b0;
    rready_mode  = 1;
    wait_all("urgent atomic", 5000);
    forced_outcome.delete();
    forced_action.delete();
    forced_delay.delete();
    default_controls();
  endtask

  // The engine holds RREADY low for the first hold cycles of RVALID. The port
  // reports R held in each cycle that follows RHeldLimit such cycles, up to
  // and including the handshake cycle.
  task automatic directed_r_held(int hold);
    axi_txn t;
    longint handshake_at;
    longint held_last;
    int     held_cycles;
    int     stall_cycles;
    int     expect_cycles;
    hits_only     = 1'b1;
    arb_ready_pct = 100;
    noise_on      = 1'b0;
    valid_gap_pct = 0;
    r_hold_limit  = hold;
    r_hold_count  = 0;
    rready_mode   = 3;
    t             = make_txn(1'b0, 8'h71, BaseLow + 52'h7000, 1, 5, AxiBurstIncr);
    issue(t);
    handshake_at = -1;
    held_last    = -1;
    held_cycles  = 0;
    stall_cycles = 0;
    while ((handshake_at < 0) || (now < handshake_at + 4)) begin
      @(negedge clk);
      if (port_tag_head.r_held) begin
        held_cycles++;
        held_last = now;
      end
      if (eng_rvalid && !eng_rready) begin
        stall_cycles++;
      end
      if (eng_rvalid && eng_rready && (handshake_at < 0)) begin
        handshake_at = now;
      end
      if (stall_cycles > hold + 100) begin
        $fatal(1, "R held: no handshake after %0d cycles of RVALID", stall_cycles);
      end
    end
    wait_all("R held");
    if (stall_cycles != hold) begin
      $fatal(1, "R held: RREADY low for %0d cycles of RVALID, %0d intended", stall_cycles, hold);
    end
    expect_cycles = (hold >= RHeldLimit) ? hold - RHeldLimit + 1 : 0;
    if (held_cycles != expect_cycles) begin
      $fatal(1, "R held for %0d cycles: r_held reported in %0d cycles, expected %0d", hold,
             held_cycles, expect_cycles);
    end
    if ((expect_cycles > 0) && (held_last != handshake_at)) begin
      $fatal(1, "R held for %0d cycles: r_held last at %0d, handshake at %0d", hold, held_last,
             handshake_at);
    end
    $display("R held for %0d cycles: r_held reported in %0d cycles, cleared after the handshake",
             hold, held_cycles);
    default_controls();
  endtask

  // A one-beat read, which leaves the table's R order with its first beat,
  // waits on R while the next read is owned by a tracker and then completed
  // by it. The owned read is the reserve head, first waiting for its
  // data and from the cycle after its completion is taken with it. No head is
  // reported once both have left R.
  task automatic directed_head_report();
    axi_txn     first;
    axi_txn     second;
    line_addr_t line;
    int         slot;
    longint     cpl_at;
    longint     refused;
    longint     waited;
    arb_ready_pct = 100;
    noise_on      = 1'b0;
    valid_gap_pct = 0;
    rready_mode   = 0;
    refused       = mcpl_refused;
    @(negedge clk);
    if (port_tag_head.valid || port_tag_head.r_held) begin
      $fatal(1, "head report %p with the port idle", port_tag_head);
    end
    force_next(OutDone, 0, 0);
    force_next(OutOwned, 50, HeadOwnedCycles);
    first = make_txn(1'b0, 8'h75, BaseLow + 52'h7400, 0, 5, AxiBurstIncr);
    issue(first);
    waited = 0;
    while (!eng_rvalid) begin
      @(negedge clk);
      if (++waited > 200) begin
        $fatal(1, "head report: first read not on R");
      end
    end
    second = make_txn(1'b0, 8'h76, BaseLow + 52'h7440, 1, 5, AxiBurstIncr);
    line   = line_addr_t'((BaseLow + 52'h7440) >> LineOffsetWidth);
    issue(second);
    wait_accepted(line, "head report");
    slot = accept_slot[line];

    // Owned without data, up to the cycle after the completion
    repeat (12) @(negedge clk);
    cpl_at = -1;
    while ((cpl_at < 0) || (now <= cpl_at + 1)) begin
      if (!port_tag_head.valid || (int'(port_tag_head.slot) != slot) ||
          !port_tag_head.wait_data) begin
        $fatal(1, "head report %p at %0d, entry %0d waiting for data expected", port_tag_head, now,
               slot);
      end
      if (mshr_port_cpl.valid && (int'(mshr_port_cpl.slot) == slot) && (cpl_at < 0)) begin
        cpl_at = now;
      end
      @(negedge clk);
      if (++waited > 400 + longint'(HeadOwnedCycles)) begin
        $fatal(1, "head report: no completion for entry %0d", slot);
      end
    end

    // Complete and still owed on R
    repeat (10) begin
      if (!port_tag_head.valid || (int'(port_tag_head.slot) != slot) ||
          port_tag_head.wait_data) begin
        $fatal(1, "head report %p at %0d, entry %0d with its data expected", port_tag_head, now,
               slot);
      end
      @(negedge clk);
    end
    rready_mode = 2;
    wait_all("head report");
    if (port_tag_head.valid) begin
      $fatal(1, "head report %p after both reads left R", port_tag_head);
    end
    if (mcpl_refused != refused) begin
      $fatal(1, "head report: completion of the oldest owed line went back without a slot");
    end
    $display(
        "head report: entry %0d waiting for data, then complete two cycles after its completion",
        slot);
    default_controls();
  endtask

  // Random traffic in which a snoop parks on the tracker of every owned write,
  // atomic or merged request in its wake cycle or up to two cycles before,
  // and no wake is urgent. Each such replay must be presented as urgent.
  task automatic directed_late_parks();
    late_parks         = 1'b1;
    late_parks_sent    = 0;
    late_parks_checked = 0;
    random_phase(LateParkTxns);
    wait_all("snoop parks up to the wake");
    if (late_parks_checked < longint'(LateParkChecks)) begin
      $fatal(1,
             "snoop parks up to the wake: %0d replays checked of %0d parks, at least %0d expected",
             late_parks_checked, late_parks_sent, LateParkChecks);
    end
    $display("snoop parks up to the wake: %0d parks, %0d replays presented urgent",
             late_parks_sent, late_parks_checked);
    default_controls();
  endtask

  task automatic random_phase(int count);
    for (int n = 0; n < count; n++) begin
      axi_txn     t;
      paddr_t     base;
      paddr_t     addr;
      int         pick;
      int         size;
      int         len;
      axi_burst_e burst;
      if ((n % 500) == 0) begin
        arb_ready_pct = $urandom_range(100, 30);
        rready_pct    = $urandom_range(100, 20);
        bready_pct    = $urandom_range(100, 20);
        valid_gap_pct = $urandom_range(60);
      end
      base = ($urandom_range(3) == 0) ? BaseHigh : BaseLow;
      addr = base + paddr_t'($urandom_range(4095)) + paddr_t'($urandom_range(3) * 4096);
      pick = $urandom_range(99);
      if (pick < 8) begin
        logic [5:0] atop;
        int         kind;
        kind = $urandom_range(3);
        size = (kind == 3) ? $urandom_range(5, 1) : $urandom_range(3);
        atop = (kind == 0) ? {2'b01, 4'($urandom())} : (kind == 1) ? {2'b10, 4'($urandom())} :
               (kind == 2) ? 6'b110000 : 6'b110001;
        addr = addr & ~paddr_t'(((kind == 3) ? (1 << size) / 2 : (1 << size)) - 1);
        if ($urandom_range(19) == 0) begin
          addr = addr | 52'h1;
        end
        issue(make_atomic(axi_id_t'(32'hA0 + $urandom_range(3)), addr, size, atop), 1'b0,
              ($urandom_range(1) == 0));
        while (pending.size() > 4) begin
          @(posedge clk);
        end
        continue;
      end
      size  = ($urandom_range(1) == 0) ? 5 : $urandom_range(4);
      burst = AxiBurstIncr;
      pick  = $urandom_range(99);
      if (pick < 15) begin
        int lens[4] = '{1, 3, 7, 15};
        burst = AxiBurstWrap;
        len   = lens[$urandom_range(3)];
        addr  = addr & ~paddr_t'((1 << size) - 1);
      end else begin
        pick = $urandom_range(99);
        len = (pick < 30) ? 0 : (pick < 60) ?
            $urandom_range(3, 1) : (pick < 90) ? $urandom_range(15, 4) : $urandom_range(63, 16);
        // Keep INCR bursts inside their 4 KiB page
        while ((int'({20'd0, addr[11:0]} & ~((1 << size) - 1)) + ((len + 1) << size)) > 4096) begin
          len = len / 2;
        end
        if ($urandom_range(49) == 0) begin
          burst = AxiBurstFixed;
        end
      end
      t = make_txn(($urandom_range(99) < 45), axi_id_t'($urandom_range(7)), addr, len, size, burst);
      if ($urandom_range(49) == 0) begin
        t.lock = 1'b1;
      end
      issue(t, ($urandom_range(1) == 0));
      while (pending.size() > 4) begin
        @(posedge clk);
      end
    end
  endtask

  // A request parked on its set with no release of its bank is presented
  // again exactly 8 cycles after its OutParkSet outcome when the port has
  // nothing else to present: a read parked twice and a write parked once
  task automatic directed_park_set();
    axi_txn t;
    hits_only      = 1'b1;
    arb_ready_pct  = 100;
    rready_mode    = 2;
    noise_on       = 1'b0;
    valid_gap_pct  = 0;
    park_set_quiet = 1'b1;
    park_reentry.delete();
    repeat (10) @(posedge clk);
    force_next(OutParkSet, 0, 0);
    force_next(OutParkSet, 0, 0);
    t = make_txn(1'b0, 8'h61, BaseLow + 52'hC040, 0, 5, AxiBurstIncr);
    issue(t);
    wait_all("read parked on its set");
    force_next(OutParkSet, 0, 0);
    t = make_txn(1'b1, 8'h62, BaseLow + 52'hC0C0, 1, 5, AxiBurstIncr);
    issue(t, 1'b1);
    wait_all("write parked on its set");
    if (park_reentry.size() != 3) begin
      $fatal(1, "%0d presentations after a set park, expected 3", park_reentry.size());
    end
    foreach (park_reentry[k]) begin
      if (park_reentry[k] != longint'(ParkSetWait)) begin
        $fatal(1, "set park %0d: presented again %0d cycles after its outcome, expected %0d", k,
               park_reentry[k], ParkSetWait);
      end
    end
    $display("set park without a release: presented again %0d cycles after each of 3 parks",
             ParkSetWait);
    default_controls();
  endtask

  // Nothing is accepted downstream, so the port fills. Write bursts count all
  // of their lines from the AW on, and the ops after the 32nd line wait.
  task automatic directed_port_full();
    axi_txn ops  [$];
    int     lines[$];
    int     accepted;
    hits_only     = 1'b1;
    noise_on      = 1'b0;
    valid_gap_pct = 0;
    arb_ready_pct = 0;

    // Four-line write bursts, then one-line writes and a read
    for (int k = 0; k < 7; k++) begin
      ops.push_back(
          make_txn(
          1'b1, 8'h70 + 8'(k % 4), BaseLow + 52'h8000 + paddr_t'(k * 256), 7, 5, AxiBurstIncr));
      lines.push_back(4);
    end
    for (int k = 0; k < 6; k++) begin
      ops.push_back(
          make_txn(
          k != 5, 8'h74 + 8'(k % 2), BaseLow + 52'h9000 + paddr_t'(k * 64), 1, 5, AxiBurstIncr));
      lines.push_back(1);
    end
    foreach (ops[k]) begin
      issue(ops[k]);
    end
    repeat (300) @(posedge clk);
    accepted = 0;
    foreach (ops[k]) begin
      if ((ops[k].ar_cycle >= 0) || (ops[k].aw_cycle >= 0)) begin
        accepted += lines[k];
      end
    end
    if (accepted != int'(PortOutstanding)) begin
      $fatal(1, "write bursts: %0d line requests accepted with nothing completing, expected %0d",
             accepted, PortOutstanding);
    end
    arb_ready_pct = 100;
    wait_all("port full with write bursts");
    $display("port full with write bursts: %0d line requests accepted", accepted);

    // A burst taken at 30 line requests holds the W beats of its later lines
    ops.delete();
    arb_ready_pct = 0;
    for (int k = 0; k < 30; k++) begin
      ops.push_back(
          make_txn(
          1'b0, 8'h78 + 8'(k % 4), BaseLow + 52'hA000 + paddr_t'(k * 64), 0, 5, AxiBurstIncr));
      issue(ops[k]);
    end
    repeat (100) @(posedge clk);
    ops.push_back(make_txn(1'b1, 8'h7C, BaseLow + 52'hB000, 7, 5, AxiBurstIncr));
    issue(ops[30]);
    repeat (100) @(posedge clk);
    if (ops[30].aw_cycle < 0) begin
      $fatal(1, "write burst refused with 30 line requests held");
    end
    if (!eng_wvalid || eng_wready) begin
      $fatal(1, "W of a write burst past 32 line requests not held");
    end
    ops.push_back(make_txn(1'b0, 8'h7D, BaseLow + 52'hB400, 0, 5, AxiBurstIncr));
    issue(ops[31]);
    repeat (100) @(posedge clk);
    if (ops[31].ar_cycle >= 0) begin
      $fatal(1, "read accepted with the port full");
    end
    arb_ready_pct = 100;
    wait_all("port full with a write burst at 30");
    default_controls();
    $display("port full with a write burst taken at 30 line requests: done");
  endtask

  // Reset in mid-traffic: the engine side is reset with the block, and lost
  // writes make the model memory the new reference
  task automatic directed_mid_reset();
    for (int n = 0; n < 24; n++) begin
      issue(make_txn(
            n[0], axi_id_t'(n % 4), BaseLow + 52'h5000 + paddr_t'(n * 72), n % 5, 5, AxiBurstIncr),
            1'b1);
    end
    repeat (120) @(posedge clk);
    @(negedge clk);
    rst_n       = 1'b0;
    eng_arvalid = 1'b0;
    eng_awvalid = 1'b0;
    eng_wvalid  = 1'b0;
    ar_cur      = null;
    aw_cur      = null;
    pending.delete();
    outstanding.delete();
    ar_queue.delete();
    aw_queue.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    for (int id = 0; id < 256; id++) begin
      r_expect[id].delete();
      b_expect[id].delete();
    end
    repeat (3) @(posedge clk);
    ref_mem.delete();
    foreach (model_mem[line]) begin
      ref_mem[line] = model_mem[line];
    end
    // A read waits at the port when reset ends
    issue(make_txn(1'b0, 8'h12, BaseLow + 52'h5000, 3, 5, AxiBurstIncr));
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < 24; n++) begin
      issue(make_txn(
            n[1], axi_id_t'(n % 4), BaseLow + 52'h5000 + paddr_t'(n * 72), n % 5, 5, AxiBurstIncr));
    end
    wait_all("traffic after a mid-traffic reset");
    $display("reset in mid-traffic, then traffic and a read in the first cycle after reset: done");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    // Reset is asserted with an edge, as at power-up, so the flops clear at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    eng_arvalid  = 1'b0;
    eng_awvalid  = 1'b0;
    eng_wvalid   = 1'b0;
    eng_rready   = 1'b0;
    eng_bready   = 1'b0;
    eng_ar       = '0;
    eng_aw       = '0;
    eng_w        = '0;
    serial_next  = 1;
    txns_done    = 0;
    merge_woken  = 0;
    merge_backs  = 0;
    merge_sent_back = 0;
    owned_released  = 0;
    mcpl_refused    = 0;
    err_lines_on = 1'b0;
    default_controls();
    ar_cur = null;
    aw_cur = null;
    ar_gap = 0;
    aw_gap = 0;
    w_gap  = 0;
    repeat (2) @(posedge clk);

    directed_reset_read();
    directed_latency();
    directed_dr04(1'b0);
    directed_dr04(1'b1);
    directed_id_order();
    directed_bursts();
    directed_wrap_lines();
    directed_atomics();
    directed_urgent_atomic();
    directed_r_held(RHeldLimit - 1);
    directed_r_held(RHeldLimit);
    directed_r_held(RHeldLimit + 5);
    directed_head_report();
    directed_late_parks();
    directed_park_set();
    directed_port_full();
    directed_mid_reset();

    random_phase(RandomTxns / 2);
    wait_all("random traffic");
    $display("random traffic without errors: %0d transactions done", txns_done);
    err_lines_on = 1'b1;
    random_phase(RandomTxns / 2);
    wait_all("random traffic with error lines");
    err_lines_on = 1'b0;
    $display("random traffic with error lines: %0d transactions done", txns_done);

    // Final memory image
    foreach (ref_mem[line]) begin
      if (model_line(line) !== ref_mem[line]) begin
        $fatal(1, "memory mismatch at line %0h", line);
      end
    end
    foreach (model_mem[line]) begin
      if (model_mem[line] !== ref_line(line)) begin
        $fatal(1, "memory mismatch at line %0h", line);
      end
    end
    foreach (outcomes_seen[kind]) begin
      $display("  outcome %-14s %0d", kind.name(), outcomes_seen[kind]);
    end
    $display("  merge wakes %0d replayed, %0d sent back, %0d reads without a slot went back",
             merge_woken, merge_sent_back, merge_backs);
    $display("  %0d owned requests went back at the release of their line", owned_released);
    $display("  %0d read completions went back without a return slot credit", mcpl_refused);
    if (merge_woken == 0 || merge_sent_back == 0 || merge_backs == 0 || owned_released == 0) begin
      $fatal(1, "merge wake paths not all exercised");
    end
    for (int e = 0; e < int'(PortOutstanding); e++) begin
      if (dut.u_table.ent_q[e].state != dh_port_pkg::EntIdle) begin
        $fatal(1, "port not idle at the end, entry %0d busy", e);
      end
    end
    $display("TEST PASSED port");
    $finish;
  end

endmodule
