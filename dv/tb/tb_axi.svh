// -----------------------------------------------------------------------------
// tb_axi.svh : AXI5 engine agent, driver and monitor in one
// -----------------------------------------------------------------------------

localparam logic [5:0] AtopSwap = 6'b110000;
localparam logic [5:0] AtopCompare = 6'b110001;
localparam int PortLineRequests = 32;

// =============================================================================
// One AXI transaction
// =============================================================================
class eng_op;
  int          port;
  bit          is_write;
  bit          is_atomic;
  axi_aw_t     aw;
  logic [AxiDataWidth-1:0] wdata[$];
  logic [AxiStrbWidth-1:0] wstrb[$];
  logic [AxiDataWidth-1:0] rdata[$];
  axi_resp_e   rresp[$];
  axi_resp_e   bresp;
  bit          got_b;
  bit          need_r;
  bit          got_r;
  bit          done;
  bit          aborted;
  bit          check_off;
  bit          error_data_any;
  int          delay;
  int          beats_sent;
  longint      t_queue;
  longint      t_addr;
  longint      t_start;
  longint      t_first;
  longint      t_end;
  int          read_token;
  int          wids[$];
  int          last_beat[line_addr_t];
  line_addr_t  lines[$];
  eng_access   access[$];
  amo_kind_e   amo_kind;
  line_t       amo_old;
  bit          amo_known;
  bit          amo_free;
  // old value taken from R, and the model's write of the result
  bit          amo_from_r;
  int          amo_wid;
  // W beats sent from the cycle the burst heads the AW queue, its AW w_lead
  // cycles later
  bit          w_first;
  int          w_lead;
  bit          w_queued;
  int          w_ahead_taken;
  int          w_ahead_refused;
  r_burst      r_owed;

  function int unsigned beats();
    return int'(aw.len) + 1;
  endfunction

  function bit alloc();
    return aw.cache[1] && (aw.cache[2] || aw.cache[3]);
  endfunction

  // Bytes a burst transfers, a whole wrap window or INCR from its start address
  function int unsigned burst_bytes();
    int unsigned nbytes = 1 << aw.size;
    int unsigned offset = int'(aw.addr[5:0]) & (nbytes - 1);
    if (aw.burst == AxiBurstWrap) return beats() * nbytes;
    return beats() * nbytes - offset;
  endfunction

  function bit is_compare();
    return aw.atop == AtopCompare;
  endfunction

  // Line offset and size of the value an atomic reads and writes. A compare
  // carries its operand and its swap value, each half the data size.
  function void amo_span(output int unsigned offset, output int unsigned vbytes);
    int unsigned nbytes = 1 << aw.size;
    offset = int'(aw.addr[5:0]);
    vbytes = is_compare() ? nbytes / 2 : nbytes;
  endfunction

  function mask_t amo_bytes();
    int unsigned offset;
    int unsigned vbytes;
    mask_t       mask = '0;
    amo_span(offset, vbytes);
    for (int unsigned k = 0; k < vbytes; k++) mask[offset+k] = 1'b1;
    return mask;
  endfunction

  // Line with the value of the atomic's bytes taken from R
  function line_t amo_returned();
    int unsigned offset;
    int unsigned vbytes;
    line_t       value = '0;
    amo_span(offset, vbytes);
    for (int unsigned k = 0; k < vbytes; k++)
    value[(offset+k)*8+:8] = rdata[0][(int'(aw.addr[4:0])+k)*8+:8];
    return value;
  endfunction

  function string name();
    return $sformatf(
        "port %0d %s id 0x%0h addr 0x%0h len %0d size %0d %s",
        port,
        is_atomic ? $sformatf(
            "atomic 0x%0h", aw.atop
        ) : (is_write ? "write" : "read"),
        aw.id,
        aw.addr,
        aw.len,
        aw.size,
        aw.burst.name()
    );
  endfunction

  // Per-line data and byte mask of the write beats
  function void line_bytes(ref line_t data[line_addr_t], ref mask_t mask[line_addr_t]);
    for (int n = 0; n < int'(beats()); n++) begin
      logic [PaddrWidth-1:0] addr = beat_addr(aw.addr, aw.len, aw.size, aw.burst, n);
      int unsigned           nbytes = 1 << aw.size;
      logic [PaddrWidth-1:0] base = addr & ~PaddrWidth'(nbytes - 1);
      for (int unsigned k = 0; k < nbytes; k++) begin
        logic [PaddrWidth-1:0] byte_addr = base + PaddrWidth'(k);
        int unsigned           lane = int'(byte_addr[4:0]);
        line_addr_t            line = line_of(byte_addr);
        int unsigned           off = int'(byte_addr[5:0]);
        if (!data.exists(line)) begin
          data[line] = '0;
          mask[line] = '0;
        end
        if (!is_write || wstrb[n][lane]) begin
          if (is_write) data[line][off*8+:8] = wdata[n][lane*8+:8];
          mask[line][off] = 1'b1;
        end
      end
    end
  endfunction
endclass

// =============================================================================
// Atomic arithmetic
// =============================================================================
function automatic logic [63:0] amo_apply(logic [5:0] atop, logic [63:0] old_value,
                                          logic [63:0] operand, logic [63:0] swap_value,
                                          int unsigned nbytes);
  logic [63:0] mask;
  logic [63:0] sign;
  logic [63:0] result;
  logic        old_lt;
  logic        old_lt_signed;
  mask   = (nbytes == 8) ? '1 : ((64'd1 << (nbytes * 8)) - 1);
  sign   = 64'd1 << (nbytes * 8 - 1);
  old_lt = (old_value & mask) < (operand & mask);
  old_lt_signed = ((old_value ^ sign) & mask) < ((operand ^ sign) & mask);
  if (atop == AtopSwap) return operand & mask;
  if (atop == AtopCompare)
    return ((old_value & mask) == (operand & mask)) ? (swap_value & mask) : (old_value & mask);
  case (atop[2:0])
    3'd0:    result = old_value + operand;
    3'd1:    result = old_value & ~operand;
    3'd2:    result = old_value ^ operand;
    3'd3:    result = old_value | operand;
    3'd4:    result = old_lt_signed ? old_value : operand;
    3'd5:    result = old_lt_signed ? operand : old_value;
    3'd6:    result = old_lt ? old_value : operand;
    default: result = old_lt ? operand : old_value;
  endcase
  // SMAX keeps the larger: old < operand picks operand
  if (atop[2:0] == 3'd4) result = old_lt_signed ? operand : old_value;
  if (atop[2:0] == 3'd5) result = old_lt_signed ? old_value : operand;
  if (atop[2:0] == 3'd6) result = old_lt ? operand : old_value;
  if (atop[2:0] == 3'd7) result = old_lt ? old_value : operand;
  return result & mask;
endfunction

// Reverse the low nbytes bytes of a value
function automatic logic [63:0] byte_swap(logic [63:0] value, int unsigned nbytes);
  logic [63:0] swapped = '0;
  for (int unsigned k = 0; k < nbytes; k++) swapped[k*8+:8] = value[(nbytes-1-k)*8+:8];
  return swapped;
endfunction

// Value of vbytes line bytes from offset, byte 0 lowest
function automatic logic [127:0] value_at(line_t line, int unsigned offset, int unsigned vbytes);
  logic [127:0] value = '0;
  for (int unsigned k = 0; k < vbytes; k++) value[k*8+:8] = line[(offset+k)*8+:8];
  return value;
endfunction

// Line bytes an atomic leaves, from the old value of its bytes. Big-endian
// operands are byte-reversed around the arithmetic.
function automatic line_t amo_result(eng_op op, line_t old_line);
  int unsigned  offset;
  int unsigned  vbytes;
  int unsigned  lane = int'(op.aw.addr[4:0]);
  bit           big = (op.aw.atop[5:4] != 2'b11) && op.aw.atop[3];
  logic [127:0] old_value = '0;
  logic [127:0] operand = '0;
  logic [127:0] swap_value = '0;
  logic [127:0] result;
  line_t        new_line = '0;
  op.amo_span(offset, vbytes);
  for (int unsigned k = 0; k < vbytes; k++) begin
    old_value[k*8+:8] = old_line[(offset+k)*8+:8];
    operand[k*8+:8]   = op.wdata[0][(lane+k)*8+:8];
    if (op.is_compare()) swap_value[k*8+:8] = op.wdata[0][(lane+vbytes+k)*8+:8];
  end
  if (op.is_compare()) begin
    result = (old_value == operand) ? swap_value : old_value;
  end else if (big) begin
    result = 128'(byte_swap(
        amo_apply(
            op.aw.atop,
            byte_swap(
                old_value[63:0], vbytes
            ),
            byte_swap(
                operand[63:0], vbytes
            ),
            '0,
            vbytes
        ),
        vbytes
    ));
  end else begin
    result = 128'(amo_apply(op.aw.atop, old_value[63:0], operand[63:0], '0, vbytes));
  end
  for (int unsigned k = 0; k < vbytes; k++) new_line[(offset+k)*8+:8] = result[k*8+:8];
  return new_line;
endfunction

// =============================================================================
// Engine agent
// =============================================================================
class eng_agent;
  int             port;
  virtual tb_eng_if vif;
  tb_cfg          cfg;
  dh_ref_model    model;

  eng_op          aw_q[$];
  eng_op          ar_q[$];
  eng_op          w_q[$];
  eng_op          wr_out[$];
  eng_op          rd_out[$];
  eng_op          aw_cur;
  eng_op          ar_cur;
  int             w_gap;
  bit             aw_shake;
  bit             w_shake;
  bit             ar_shake;
  bit             b_shake;
  bit             r_shake;
  axi_b_t         b_seen;
  axi_r_t         r_seen;

  bit             trace;
  // B and R channels held by the engine
  bit             hold_b;
  bit             hold_r;

  // AR and AW accepted in one cycle: lines each takes, the lines the port
  // held before as counted at the pins, and ready in the two cycles after
  longint         pair_cycle;
  int             pair_ar_lines;
  int             pair_aw_lines;
  int             pair_held;
  bit [1:0]       pair_arready;
  bit [1:0]       pair_awready;
  int             pairs;

  // statistics
  longint         reads_done;
  longint         writes_done;
  longint         lines_done;
  longint         latency[$];
  bit             keep_latency;
  longint         last_progress;

  // traffic generator
  int             gen_mode;
  int             gen_pct;
  longint         gen_next;
  line_addr_t     region_base;
  int unsigned    region_lines;
  line_addr_t     atomic_base;
  int unsigned    atomic_lines;
  int unsigned    stream_stride;
  int unsigned    group_lines;
  int unsigned    group_stride;
  bit             gen_atomics;
  bit             gen_noalloc;
  int             id_base;

  function new(int port, virtual tb_eng_if vif, tb_cfg cfg, dh_ref_model model);
    this.port  = port;
    this.vif   = vif;
    this.cfg   = cfg;
    this.model = model;
    gen_pct    = 50;
    id_base    = port * 16;
    pair_cycle = -10;
  endfunction

  function int outstanding();
    return aw_q.size() + ar_q.size() + wr_out.size() + rd_out.size() +
           (aw_cur != null ? 1 : 0) + (ar_cur != null ? 1 : 0);
  endfunction

  function int reads_open();
    return ar_q.size() + (ar_cur != null ? 1 : 0) + rd_out.size();
  endfunction

  function int writes_open();
    return aw_q.size() + (aw_cur != null ? 1 : 0) + wr_out.size();
  endfunction

  function bit id_busy(axi_id_t id);
    foreach (wr_out[i]) if (wr_out[i].aw.id == id) return 1;
    foreach (rd_out[i]) if (rd_out[i].aw.id == id) return 1;
    foreach (aw_q[i]) if (aw_q[i].aw.id == id) return 1;
    foreach (ar_q[i]) if (ar_q[i].aw.id == id) return 1;
    if (aw_cur != null && aw_cur.aw.id == id) return 1;
    if (ar_cur != null && ar_cur.aw.id == id) return 1;
    return 0;
  endfunction

  // ===========================================================================
  // Building transactions
  // ===========================================================================
  function eng_op make(bit is_write, logic [PaddrWidth-1:0] addr, int len, int size,
                       axi_burst_e burst, logic [3:0] cache, axi_id_t id);
    eng_op op = new();
    op.port     = port;
    op.is_write = is_write;
    op.aw       = '0;
    op.aw.id    = id;
    op.aw.addr  = addr;
    op.aw.len   = 8'(len);
    op.aw.size  = 3'(size);
    op.aw.burst = burst;
    op.aw.cache = cache;
    op.aw.prot  = 3'b000;
    op.need_r   = !is_write;
    op.t_queue  = model.now;
    if (is_write) begin
      for (int n = 0; n < len + 1; n++) begin
        logic [PaddrWidth-1:0] a = beat_addr(addr, 8'(len), 3'(size), burst, n);
        int unsigned           nbytes = 1 << size;
        logic [AxiStrbWidth-1:0] strb = '0;
        for (int unsigned k = 0; k < nbytes; k++) strb[(int'(a[4:0])&~(nbytes-1))+k] = 1'b1;
        op.wdata.push_back({tb_rand::next(), tb_rand::next(), tb_rand::next(), tb_rand::next()});
        op.wstrb.push_back(strb);
      end
    end
    return op;
  endfunction

  function eng_op read_line(line_addr_t line, bit alloc, axi_id_t id);
    return make(0, paddr_of(line), 1, 5, AxiBurstIncr, alloc ? 4'b1111 : 4'b0011, id);
  endfunction

  function eng_op write_line(line_addr_t line, bit alloc, axi_id_t id);
    return make(1, paddr_of(line), 1, 5, AxiBurstIncr, alloc ? 4'b1111 : 4'b0011, id);
  endfunction

  // Write of the bytes in mask of one line, as two full-width beats
  function eng_op write_bytes(line_addr_t line, line_t data, mask_t mask, bit alloc, axi_id_t id);
    eng_op op = make(1, paddr_of(line), 1, 5, AxiBurstIncr, alloc ? 4'b1111 : 4'b0011, id);
    op.wdata[0] = data[255:0];
    op.wdata[1] = data[511:256];
    op.wstrb[0] = mask[31:0];
    op.wstrb[1] = mask[63:32];
    return op;
  endfunction

  // atop: 6'b01_0_ooo store, 6'b10_0_ooo load, 6'b110000 swap, 6'b110001 compare
  function eng_op atomic(logic [PaddrWidth-1:0] addr, logic [5:0] atop, int size,
                         logic [127:0] operand, logic [127:0] swap_value, axi_id_t id);
    eng_op       op = make(1, addr, 0, size, AxiBurstIncr, 4'b1111, id);
    int unsigned nbytes = 1 << size;
    int unsigned lane = int'(addr[4:0]);
    logic [AxiDataWidth-1:0] data = '0;
    op.is_atomic = 1;
    op.aw.atop   = atop;
    op.need_r    = (atop[5:4] != 2'b01);
    if (op.is_compare()) begin
      for (int unsigned k = 0; k < nbytes / 2; k++) begin
        data[(lane+k)*8+:8]            = operand[k*8+:8];
        data[(lane+nbytes/2+k)*8+:8]   = swap_value[k*8+:8];
      end
    end else begin
      for (int unsigned k = 0; k < nbytes; k++) data[(lane+k)*8+:8] = operand[k*8+:8];
    end
    op.wdata[0] = data;
    return op;
  endfunction

  function void push(eng_op op);
    op.delay   = op.w_first ? op.w_lead : int'(tb_rand::below(cfg.valid_gap_max + 1));
    op.t_queue = model.now;
    if (op.is_write) aw_q.push_back(op);
    else ar_q.push_back(op);
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================
  function void reset();
    foreach (wr_out[i]) wr_out[i].aborted = 1;
    foreach (rd_out[i]) rd_out[i].aborted = 1;
    foreach (aw_q[i]) aw_q[i].aborted = 1;
    foreach (ar_q[i]) ar_q[i].aborted = 1;
    if (aw_cur != null) aw_cur.aborted = 1;
    if (ar_cur != null) ar_cur.aborted = 1;
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    wr_out.delete();
    rd_out.delete();
    aw_cur = null;
    ar_cur = null;
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.arvalid = 1'b0;
    vif.bready  = 1'b0;
    vif.rready  = 1'b0;
    vif.aw      = '0;
    vif.w       = '0;
    vif.ar      = '0;
    last_progress = model.now;
  endfunction

  // ===========================================================================
  // Sample, before the clock edge
  // ===========================================================================
  function void sample ();
    eng_op pair_aw;
    eng_op pair_ar;
    aw_shake = vif.awvalid && vif.awready;
    w_shake  = vif.wvalid && vif.wready;
    ar_shake = vif.arvalid && vif.arready;
    b_shake  = vif.bvalid && vif.bready;
    r_shake  = vif.rvalid && vif.rready;
    b_seen   = vif.b;
    r_seen   = vif.r;
    pair_aw  = aw_cur;
    pair_ar  = ar_cur;
    sample_pair();
    model.r_sample(port, vif.rvalid && !vif.rready);
    if (vif.rvalid) show_beat();
    else model.r_show(port, null, 0);
    if (aw_shake && ar_shake) pair_held = entries_held();
    if (vif.wvalid && w_q.size() > 0 && w_q[0].t_addr == 0 && !(aw_shake && aw_cur == w_q[0])) begin
      if (w_shake) w_q[0].w_ahead_taken++;
      else w_q[0].w_ahead_refused++;
    end

    if (trace) begin
      if (aw_shake) $display("[%0d] AW %s", model.now, aw_cur.name());
      if (w_shake)
        $display(
            "[%0d] W port %0d last %0b strb %h data %h",
            model.now,
            port,
            vif.w.last,
            vif.w.strb,
            vif.w.data
        );
      if (ar_shake) $display("[%0d] AR %s", model.now, ar_cur.name());
      if (b_shake)
        $display("[%0d] B port %0d id 0x%0h %s", model.now, port, b_seen.id, b_seen.resp.name());
      if (r_shake)
        $display(
            "[%0d] R port %0d id 0x%0h %s last %0b data %h",
            model.now,
            port,
            r_seen.id,
            r_seen.resp.name(),
            r_seen.last,
            r_seen.data
        );
    end
    if (aw_shake) begin
      aw_cur.t_addr = model.now;
      open_lines(aw_cur);
      if (aw_cur.is_atomic && aw_cur.need_r) owe_r(aw_cur);
      if (!aw_cur.w_queued) w_q.push_back(aw_cur);
      // a line whose beats came ahead of the AW is formed with the AW
      if (!aw_cur.is_atomic)
        for (int n = 0; n < aw_cur.beats_sent; n++) write_lines_ready(aw_cur, n);
      wr_out.push_back(aw_cur);
      aw_cur = null;
    end
    if (w_shake) begin
      eng_op op = w_q[0];
      if (vif.w.last != (op.beats_sent == int'(op.beats()) - 1))
        model.tb_error($sformatf("%s: WLAST on the wrong beat", op.name()));
      op.beats_sent++;
      // each line may be written once its own beats and its AW are in
      if (!op.is_atomic && op.t_addr != 0) write_lines_ready(op, op.beats_sent - 1);
      if (op.beats_sent == int'(op.beats())) begin
        op.t_start = model.now;
        void'(w_q.pop_front());
        write_started(op);
        model.r_formed(op.r_owed);
      end
    end
    if (ar_shake) begin
      ar_cur.t_addr     = model.now;
      ar_cur.read_token = model.read_open(model.now);
      open_lines(ar_cur);
      owe_r(ar_cur);
      rd_out.push_back(ar_cur);
      ar_cur = null;
    end
    if (b_shake) take_b();
    if (r_shake) take_r();
    if (aw_shake && ar_shake) begin
      pair_cycle    = model.now;
      pair_ar_lines = entries(pair_ar);
      pair_aw_lines = entries(pair_aw);
      pairs++;
    end
  endfunction

  // ===========================================================================
  // Ready after an AR and an AW in one cycle
  // ===========================================================================
  // Line requests a burst takes: one per line, and one more for the wrapped
  // beats of a WRAP read that does not start at its wrap boundary
  function int entries(eng_op op);
    int unsigned window = int'(op.beats()) << op.aw.size;
    bit          wraps = op.aw.burst == AxiBurstWrap && (int'(op.aw.addr) % window) != 0;
    return op.lines.size() + ((!op.is_write && wraps) ? 1 : 0);
  endfunction

  // Upper bound of the line requests the port holds, from the bursts it has
  // not answered
  function int entries_held();
    int held = 0;
    foreach (rd_out[i]) held += entries(rd_out[i]);
    foreach (wr_out[i]) held += entries(wr_out[i]);
    return held;
  endfunction

  function void sample_pair();
    int k = int'(model.now - pair_cycle) - 1;
    if (k < 0 || k > 1) return;
    pair_arready[k] = vif.arready;
    pair_awready[k] = vif.awready;
    if (k == 1)
      functional_cover.ready_pair(
          2 * (pair_ar_lines > pair_aw_lines ? pair_ar_lines : pair_aw_lines) >=
          PortLineRequests - pair_held,
          !pair_arready[0] || !pair_awready[0], pair_arready[1] && pair_awready[1]);
  endfunction

  function void open_lines(eng_op op);
    line_t data[line_addr_t];
    mask_t mask[line_addr_t];
    if (op.lines.size() > 0) return;
    op.line_bytes(data, mask);
    foreach (mask[line]) begin
      op.lines.push_back(line);
      op.access.push_back(
          model.eng_open(
          line, port, op.is_write && !op.is_atomic, op.is_atomic, op.alloc(), mask[line] == '1));
    end
    functional_cover.eng_open(op);
  endfunction

  // Burst whose beat R shows, the oldest read or atomic of the beat's ID
  // still owed on R, and whether the beat is the last of its line
  function void show_beat();
    int    index;
    int    beat;
    bit    line_end;
    eng_op op = oldest(rd_out, vif.r.id, 1, index);
    if (op == null) op = oldest(wr_out, vif.r.id, 1, index);
    if (op == null) begin
      model.r_show(port, null, 0);
      return;
    end
    beat     = op.rdata.size();
    line_end = op.is_atomic || beat + 1 >= int'(op.beats()) || line_of(
        beat_addr(op.aw.addr, op.aw.len, op.aw.size, op.aw.burst, beat)
    ) != line_of(
        beat_addr(op.aw.addr, op.aw.len, op.aw.size, op.aw.burst, beat + 1)
    );
    model.r_show(port, op.r_owed, line_end);
  endfunction

  // Burst owed on R, and the first beat of each line's share of it
  function void owe_r(eng_op op);
    int  beats = op.is_atomic ? 1 : int'(op.beats());
    bit  formed = !op.is_atomic || op.beats_sent == int'(op.beats());
    op.r_owed = model.r_open(port, op.is_atomic, beats, formed, op.error_data_any);
    foreach (op.lines[i]) begin
      op.access[i].burst   = op.r_owed;
      op.access[i].r_first = 0;
      for (int n = beats - 1; n >= 0; n--)
      if (line_of(beat_addr(op.aw.addr, op.aw.len, op.aw.size, op.aw.burst, n)) == op.lines[i])
        op.access[i].r_first = n;
    end
  endfunction

  // An atomic whose old value is one the line holds alone has its result
  // entered at once. Otherwise R gives the old value, and reads of the line
  // wait for it.
  function void write_started(eng_op op);
    line_t      value;
    line_addr_t line = line_of(op.aw.addr);
    if (!op.is_atomic) return;
    if (!op.amo_free) op.amo_known = model.current(line, value, op.amo_bytes());
    op.amo_old = value;
    if (op.amo_known) begin
      op.amo_wid = model.amo_begin(line, amo_result(op, value), op.amo_bytes(), op.t_start, port);
    end else if (op.need_r && !op.check_off) begin
      op.amo_from_r = 1;
      model.amo_hold(line, op.t_start);
    end else if (!op.amo_free && !op.check_off) begin
      model.tb_error($sformatf("%s: atomic issued to a line with a write in flight", op.name()));
    end
  endfunction

  function void atomic_returned(eng_op op);
    line_addr_t line = line_of(op.aw.addr);
    if (!op.amo_from_r) return;
    if (op.rresp[0] == AxiRespOkay) begin
      op.amo_old   = op.amo_returned();
      op.amo_known = model.check_bytes(
          line, op.amo_old, op.amo_bytes(), op.t_start, model.now, 1, op.name());
      if (op.amo_known)
        op.amo_wid = model.amo_begin(
            line, amo_result(op, op.amo_old), op.amo_bytes(), op.t_start, port
        );
    end
    model.amo_release(line, op.t_start);
  endfunction

  function void write_lines_ready(eng_op op, int beat);
    line_t data[line_addr_t];
    mask_t mask[line_addr_t];
    if (op.last_beat.size() == 0) begin
      for (int n = 0; n < int'(op.beats()); n++) begin
        logic [PaddrWidth-1:0] addr = beat_addr(op.aw.addr, op.aw.len, op.aw.size, op.aw.burst, n);
        op.last_beat[line_of(addr)] = n;
      end
    end
    op.line_bytes(data, mask);
    foreach (op.last_beat[line])
    if (op.last_beat[line] == beat && mask.exists(line))
      op.wids.push_back(model.write_begin(
                        line, data[line], mask[line], model.now, port, access_of(op, line)));
  endfunction

  function eng_access access_of(eng_op op, line_addr_t line);
    foreach (op.lines[i]) if (op.lines[i] == line) return op.access[i];
    return null;
  endfunction

  function eng_op oldest(ref eng_op list[$], input axi_id_t id, input bit want_r, output int index);
    index = -1;
    foreach (list[i]) begin
      if (list[i].aw.id != id) continue;
      if (want_r && (!list[i].need_r || list[i].got_r)) continue;
      if (!want_r && list[i].got_b) continue;
      index = i;
      return list[i];
    end
    return null;
  endfunction

  function void take_b();
    int    index;
    eng_op op = oldest(wr_out, b_seen.id, 0, index);
    if (op == null) begin
      model.error($sformatf("port %0d: B with id 0x%0h and no write outstanding", port, b_seen.id));
      return;
    end
    if (op.beats_sent != int'(op.beats()))
      model.error($sformatf("%s: B before the last W beat", op.name()));
    op.got_b = 1;
    op.bresp = axi_resp_e'(b_seen.resp);
    if (!op.need_r || op.got_r) finish_write(op, index);
  endfunction

  function void take_r();
    int    index;
    eng_op op;
    op = oldest(rd_out, r_seen.id, 1, index);
    if (op == null) begin
      op = oldest(wr_out, r_seen.id, 1, index);
      if (op == null || !op.is_atomic) begin
        model.error($sformatf("port %0d: R with id 0x%0h and no read outstanding", port, r_seen.id
                    ));
        return;
      end
    end
    if (op.rdata.size() == 0) op.t_first = model.now;
    op.rdata.push_back(r_seen.data);
    model.r_beat(op.r_owed);
    op.rresp.push_back(axi_resp_e'(r_seen.resp));
    if (op.is_atomic) begin
      if (!r_seen.last) model.error($sformatf("%s: atomic R without RLAST", op.name()));
      op.got_r = 1;
      atomic_returned(op);
      if (op.got_b) finish_write(op, index);
      return;
    end
    if (r_seen.last != (op.rdata.size() == int'(op.beats())))
      model.error($sformatf("%s: RLAST on beat %0d", op.name(), op.rdata.size() - 1));
    if (op.rdata.size() == int'(op.beats())) begin
      op.got_r = 1;
      finish_read(op, index);
    end
  endfunction

  // ===========================================================================
  // Completion checks
  // ===========================================================================
  function void finish_read(eng_op op, int index);
    line_t       data[line_addr_t];
    mask_t       mask[line_addr_t];
    line_t       seen[line_addr_t];
    mask_t       seen_mask[line_addr_t];
    line_t       wrapped[line_addr_t];
    mask_t       wrapped_mask[line_addr_t];
    bit          error_beat = 0;
    int unsigned compared = 0;
    int unsigned skipped = 0;
    op.t_end = model.now;
    rd_out.delete(index);
    for (int n = 0; n < int'(op.beats()); n++) begin
      logic [PaddrWidth-1:0] addr = beat_addr(op.aw.addr, op.aw.len, op.aw.size, op.aw.burst, n);
      int unsigned           nbytes = 1 << op.aw.size;
      logic [PaddrWidth-1:0] base = addr & ~PaddrWidth'(nbytes - 1);
      // GO-Err returns all ones, an uncorrectable data error the stored data
      if (op.rresp[n] == AxiRespSlvErr) begin
        error_beat = 1;
        if (!model.ecc_flips.exists(line_of(base))) begin
          skipped += nbytes - int'(addr - base);
          // an unsupported request's SLVERR beats carry no defined data
          if (!op.error_data_any) begin
            for (int unsigned k = 0; k < nbytes; k++) begin
              int unsigned lane = int'(base[4:0]) + k;
              if (op.rdata[n][lane*8+:8] !== 8'hff)
                model.error($sformatf("%s: SLVERR beat %0d without all-ones data", op.name(), n));
            end
          end
          continue;
        end
      end else if (op.rresp[n] != AxiRespOkay) begin
        model.error($sformatf("%s: beat %0d response %s", op.name(), n, op.rresp[n].name()));
      end
      for (int unsigned k = 0; k < nbytes; k++) begin
        logic [PaddrWidth-1:0] byte_addr = base + PaddrWidth'(k);
        line_addr_t            line = line_of(byte_addr);
        int unsigned           off = int'(byte_addr[5:0]);
        if (byte_addr < addr) continue;
        if (!seen.exists(line)) begin
          seen[line]         = '0;
          seen_mask[line]    = '0;
          wrapped[line]      = '0;
          wrapped_mask[line] = '0;
        end
        if (seen_mask[line][off] || wrapped_mask[line][off])
          model.tb_error($sformatf("%s: byte 0x%0h returned by two beats", op.name(), byte_addr));
        // the wrapped beats of the first line are read by a line request of their own
        if (op.aw.burst == AxiBurstWrap && byte_addr < op.aw.addr) begin
          wrapped[line][off*8+:8] = op.rdata[n][int'(byte_addr[4:0])*8+:8];
          wrapped_mask[line][off] = 1'b1;
        end else begin
          seen[line][off*8+:8] = op.rdata[n][int'(byte_addr[4:0])*8+:8];
          seen_mask[line][off] = 1'b1;
        end
        compared++;
      end
    end

    // every byte of the burst, wrapped beats included, is held against the model
    if (!op.error_data_any && compared + skipped != op.burst_bytes())
      model.tb_error($sformatf(
                     "%s: %0d bytes compared and %0d skipped of %0d",
                     op.name(),
                     compared,
                     skipped,
                     op.burst_bytes()
                     ));
    // only the first line is formed at the AR and held to the port's order
    if (!op.check_off)
      foreach (seen[line]) begin
        int order_port = line == line_of(op.aw.addr) ? port : -1;
        if (seen_mask[line] != '0)
          model.judge_read(line, model.ecc_unflip(line, seen[line]), seen_mask[line], op.t_addr,
                           op.t_end, op.name(), order_port);
        if (wrapped_mask[line] != '0)
          model.judge_read(line, model.ecc_unflip(line, wrapped[line]), wrapped_mask[line],
                           op.t_addr, op.t_end, op.name(), order_port);
      end
    model.read_close(op.read_token);
    close_lines(op, !error_beat);
    reads_done++;
    lines_done += longint'(op.lines.size());
    if (keep_latency) latency.push_back(op.t_first - op.t_addr);
    op.done = 1;
    last_progress = model.now;
  endfunction

  function void finish_write(eng_op op, int index);
    int outcome;
    op.t_end = model.now;
    wr_out.delete(index);
    if (op.is_atomic) begin
      finish_atomic(op);
    end else begin
      if (op.bresp == AxiRespOkay) outcome = 0;
      else if (op.bresp == AxiRespSlvErr) outcome = (op.wids.size() > 1) ? 2 : 1;
      else begin
        model.error($sformatf("%s: B response %s", op.name(), op.bresp.name()));
        outcome = 2;
      end
      // an exclusive write is answered OKAY and writes nothing
      if (op.aw.lock && outcome == 0) outcome = 1;
      foreach (op.wids[i]) model.write_end(op.wids[i], outcome, model.now);
      close_lines(op, outcome == 0);
      // SLVERR names no line, so each line of a longer burst may be written
      if (outcome == 2) foreach (op.lines[i]) model.maybe_written(op.lines[i]);
    end
    writes_done++;
    lines_done += longint'(op.lines.size());
    if (keep_latency) latency.push_back(op.t_end - op.t_addr);
    op.done = 1;
    last_progress = model.now;
  endfunction

  function void finish_atomic(eng_op op);
    int unsigned offset;
    int unsigned vbytes;
    line_addr_t  line = line_of(op.aw.addr);
    line_t       returned = op.need_r && op.rresp.size() > 0 ? op.amo_returned() : '0;
    op.amo_span(offset, vbytes);
    if (op.amo_known && !op.amo_from_r && op.bresp == AxiRespOkay) begin
      bit has_r = op.need_r && op.rresp.size() > 0 && op.rresp[0] == AxiRespOkay;
      op.amo_old = model.atomic_base(
          line,
          op.t_start,
          op.amo_old,
          has_r,
          op.t_first,
          returned,
          has_r ? op.amo_bytes() : '0,
          op.amo_bytes()
      );
    end
    if (op.bresp != AxiRespOkay) begin
      if (op.bresp != AxiRespSlvErr)
        model.error($sformatf("%s: B response %s", op.name(), op.bresp.name()));
      if (op.amo_wid != 0) model.amo_end(op.amo_wid, '0, 0, 0);
      close_lines(op, 0);
      return;
    end
    if (op.need_r && !op.check_off) begin
      if (op.rresp[0] != AxiRespOkay)
        model.error($sformatf("%s: R response %s with B OKAY", op.name(), op.rresp[0].name()));
      else if (op.amo_known && !model.bytes_equal(returned, op.amo_old, op.amo_bytes()))
        model.error($sformatf(
                    "%s: returned 0x%0h, expected original 0x%0h",
                    op.name(),
                    value_at(
                        returned, offset, vbytes
                    ),
                    value_at(
                        op.amo_old, offset, vbytes
                    )
                    ));
    end
    // an old value from R came before any drop that holds the result
    if (op.amo_wid != 0) model.amo_end(op.amo_wid, amo_result(op, op.amo_old), 1, op.amo_from_r);
    close_lines(op, 1);
  endfunction

  function void close_lines(eng_op op, bit performed);
    functional_cover.eng_close(op, performed);
    foreach (op.lines[i]) model.eng_close(op.lines[i], op.access[i], performed);
  endfunction

  // ===========================================================================
  // Drive, after the clock edge
  // ===========================================================================
  function void drive();
    generate_traffic();

    // W ahead of AW, only for the burst next in AW order
    if (aw_cur != null && aw_cur.w_first && !aw_cur.w_queued) begin
      w_q.push_back(aw_cur);
      aw_cur.w_queued = 1;
    end else if (aw_cur == null && aw_q.size() > 0 && aw_q[0].w_first && !aw_q[0].w_queued) begin
      w_q.push_back(aw_q[0]);
      aw_q[0].w_queued = 1;
    end

    // AW
    if (aw_cur == null && aw_q.size() > 0) begin
      if (aw_q[0].delay > 0) aw_q[0].delay--;
      else aw_cur = aw_q.pop_front();
    end
    vif.awvalid = (aw_cur != null);
    if (aw_cur != null) vif.aw = aw_cur.aw;

    // W, after the address of the same burst
    if (w_shake) w_gap = int'(tb_rand::below(cfg.valid_gap_max + 1));
    if (w_q.size() > 0 && vif.wvalid && !w_shake) begin
      // held until accepted
    end else if (w_q.size() > 0 && w_gap == 0) begin
      eng_op op = w_q[0];
      vif.wvalid = 1'b1;
      vif.w.data = op.wdata[op.beats_sent];
      vif.w.strb = op.wstrb[op.beats_sent];
      vif.w.last = (op.beats_sent == int'(op.beats()) - 1);
    end else begin
      vif.wvalid = 1'b0;
      if (w_gap > 0) w_gap--;
    end

    // AR
    if (ar_cur == null && ar_q.size() > 0) begin
      if (ar_q[0].delay > 0) ar_q[0].delay--;
      else ar_cur = ar_q.pop_front();
    end
    vif.arvalid = (ar_cur != null);
    if (ar_cur != null)
      vif.ar = '{
          id: ar_cur.aw.id,
          addr: ar_cur.aw.addr,
          len: ar_cur.aw.len,
          size: ar_cur.aw.size,
          burst: ar_cur.aw.burst,
          lock: ar_cur.aw.lock,
          cache: ar_cur.aw.cache,
          prot: ar_cur.aw.prot
      };

    // B and R ready
    vif.bready = tb_rand::chance(cfg.ready_pct) && !hold_b;
    vif.rready = tb_rand::chance(cfg.ready_pct) && !hold_r;
  endfunction

  // ===========================================================================
  // Traffic generator
  // ===========================================================================
  // 0 scripted only, 1 random mixed, 2 distinct-line read stream,
  // 3 read hits over a small set, 4 partial write hits, 5 distinct-line writes
  function void generate_traffic();
    if (gen_mode == 0) return;
    if (model.now < gen_next) return;
    if (!tb_rand::chance(gen_pct)) return;
    case (gen_mode)
      1: gen_random();
      2: if (reads_open() < int'(cfg.max_reads)) begin
           push(read_line(region_base + line_addr_t'(region_lines), 1, axi_id_t'(id_base + int'(tb_rand::below(4)))));
           region_lines += stream_stride;
         end
      3: if (reads_open() < int'(cfg.max_reads))
           push(read_line(region_base + line_addr_t'(tb_rand::below(region_lines) * stream_stride), 1,
                          axi_id_t'(id_base + int'(tb_rand::below(4)))));
      4: if (writes_open() < int'(cfg.max_writes)) begin
           line_t data = tb_rand::line();
           mask_t mask = mask_t'(tb_rand::next()) & 64'h0000_ffff_0000_ffff;
           if (mask == '0) mask = 64'h1;
           push(write_bytes(region_base + line_addr_t'(tb_rand::below(region_lines) * stream_stride),
                            data, mask, 1, axi_id_t'(id_base + int'(tb_rand::below(4)))));
         end
      5: if (writes_open() < int'(cfg.max_writes)) begin
           push(write_line(region_base + line_addr_t'(region_lines), 1, axi_id_t'(id_base + int'(tb_rand::below(4)))));
           region_lines += stream_stride;
         end
      default: ;
    endcase
  endfunction

  // Region index to line: groups of consecutive lines, groups a stride apart
  function line_addr_t map_line(int unsigned index);
    int unsigned member;
    int unsigned group;
    if (group_lines == 0) return region_base + line_addr_t'(index);
    member = index % group_lines;
    group  = index / group_lines;
    return region_base + line_addr_t'(member) + line_addr_t'(group * group_stride);
  endfunction

  function void gen_random();
    int unsigned pick = tb_rand::below(100);
    axi_id_t     id = axi_id_t'(id_base + int'(tb_rand::below(6)));
    logic [3:0]  cache = (gen_noalloc && tb_rand::chance(20)) ? 4'b0011 : 4'b1111;
    int unsigned index = tb_rand::below(region_lines);
    line_addr_t  line = map_line(index);
    int          size;
    int          len;
    axi_burst_e  burst;
    logic [PaddrWidth-1:0] addr;

    // atomics go to quiet lines of their own region
    if (gen_atomics && atomic_lines > 0 && pick < 12) begin
      line_addr_t aline = atomic_base + line_addr_t'(tb_rand::below(atomic_lines));
      int         asize = tb_rand::chance(50) ? 3 : 2;
      logic [5:0] atop;
      int unsigned kind = tb_rand::below(4);
      axi_id_t    aid = axi_id_t'(128 + port * 8 + int'(tb_rand::below(8)));
      if (writes_open() >= int'(cfg.max_writes) || id_busy(aid)) return;
      if (model.inflight.exists(aline)) return;
      case (kind)
        0: atop = {2'b01, 1'b0, 3'(tb_rand::below(8))};
        1: atop = {2'b10, 1'b0, 3'(tb_rand::below(8))};
        2: atop = 6'b110000;
        default: begin
          atop  = 6'b110001;
          asize = asize + 1;
        end
      endcase
      addr = paddr_of(aline) + PaddrWidth'(tb_rand::below(64 >> asize) << asize);
      begin
        eng_op op = atomic(
            addr,
            atop,
            asize,
            128'(tb_rand::chance(
                50
            ) ? 64'(tb_rand::below(
                16
            )) : tb_rand::next()),
            128'(tb_rand::next()),
            aid
        );
        line_t value;
        // A store on bytes that a GO-Err drop left with two values is skipped.
        // It returns no R, so the pins never show which value it combined with.
        if (!op.need_r && !model.current(aline, value, op.amo_bytes())) return;
        // the line counts as busy from now, so no other atomic joins it
        void'(model.eng_open(aline, port, 0, 1, 1, 0));
        model.inflight[aline][model.inflight[aline].size()-1].t_begin = -1;
        op.lines.push_back(aline);
        op.access.push_back(model.inflight[aline][model.inflight[aline].size()-1]);
        push(op);
      end
      return;
    end

    // plain burst shapes
    case (tb_rand::below(
        6
    ))
      0: begin
        size = 5;
        len = 1;
        burst = AxiBurstIncr;
      end
      1: begin
        size = 5;
        len = 0;
        burst = AxiBurstIncr;
      end
      2: begin
        size = 5;
        len = 3;
        burst = AxiBurstIncr;
      end
      3: begin
        size = int'(tb_rand::below(5));
        len = int'(tb_rand::below(4));
        burst = AxiBurstIncr;
      end
      4: begin
        size = 5;
        len = 1;
        burst = AxiBurstWrap;
      end
      default: begin
        size = 4;
        len = 3;
        burst = AxiBurstWrap;
      end
    endcase
    addr = paddr_of(line) + PaddrWidth'(tb_rand::below(64));
    addr = addr & ~PaddrWidth'((1 << size) - 1);
    if (burst == AxiBurstIncr) begin
      // keep the burst inside the region and a 4 KiB page
      logic [PaddrWidth-1:0] last = addr + PaddrWidth'(32'((len + 1) << size) - 1);
      if (last[PaddrWidth-1:12] != addr[PaddrWidth-1:12]) return;
      if (line_of(
              last
          ) != line && (line_of(
              last
          ) != line + 1 || index + 1 >= region_lines || map_line(
              index + 1
          ) != line + 1))
        return;
    end
    if (pick < 55) begin
      if (reads_open() >= int'(cfg.max_reads)) return;
      push(make(0, addr, len, size, burst, cache, id));
    end else begin
      eng_op op;
      if (writes_open() >= int'(cfg.max_writes)) return;
      op = make(1, addr, len, size, burst, cache, id);
      // partial strobes on some beats
      foreach (op.wstrb[n]) if (tb_rand::chance(30)) op.wstrb[n] &= AxiStrbWidth'(tb_rand::next());
      push(op);
    end
  endfunction
endclass
