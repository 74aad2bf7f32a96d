// -----------------------------------------------------------------------------
// tb_port_pkg.sv : engine port testbench transactions and AXI helpers
// -----------------------------------------------------------------------------
package tb_port_pkg;
  import dh_pkg::*;

  typedef logic [AxiDataWidth-1:0] beat_t;
  typedef logic [AxiStrbWidth-1:0] lanes_t;
  typedef logic [PaddrWidth-1:0] paddr_t;

  // ===========================================================================
  // AXI transaction with its expected responses
  // ===========================================================================
  class axi_txn;
    int unsigned       serial;
    bit                is_write;
    bit                is_atomic;
    axi_id_t           id;
    paddr_t            addr;
    logic        [7:0] len;
    logic        [2:0] size;
    axi_burst_e        burst;
    bit                lock;
    logic        [3:0] cache;
    logic        [5:0] atop;
    bit                full_strobes;
    bit                compare_hit;

    beat_t             wdata         [$];
    lanes_t            wstrb         [$];

    beat_t             exp_rdata     [$];
    lanes_t            exp_rlanes    [$];
    axi_resp_e         exp_rresp     [$];
    axi_resp_e         exp_bresp;
    bit                has_r;
    bit                has_b;
    int unsigned       r_seen;
    bit                r_done;
    bit                b_done;

    line_addr_t        foot_line     [$];
    line_strb_t        foot_mask     [$];

    longint            ar_cycle;
    longint            aw_cycle;
    longint            first_r_cycle;
    longint            last_r_cycle;

    function new(int unsigned serial_number);
      serial        = serial_number;
      r_seen        = 0;
      r_done        = 1'b0;
      b_done        = 1'b0;
      has_r         = 1'b0;
      has_b         = 1'b0;
      ar_cycle      = -1;
      aw_cycle      = -1;
      first_r_cycle = -1;
      last_r_cycle  = -1;
      exp_bresp     = AxiRespOkay;
    endfunction

    function bit finished();
      return (!has_r || r_done) && (!has_b || b_done);
    endfunction

    function string describe();
      return $sformatf(
          "#%0d %s id=%0h addr=%0h len=%0d size=%0d burst=%0d lock=%0d atop=%0h",
          serial,
          is_write ? "W" : "R",
          id,
          addr,
          len,
          size,
          burst,
          lock,
          atop
      );
    endfunction

    function void add_foot(paddr_t byte_addr);
      line_addr_t line;
      int         found;
      line  = byte_addr[PaddrWidth-1:LineOffsetWidth];
      found = -1;
      foreach (foot_line[k]) begin
        if (foot_line[k] == line) begin
          found = k;
        end
      end
      if (found < 0) begin
        foot_line.push_back(line);
        foot_mask.push_back('0);
        found = foot_line.size() - 1;
      end
      foot_mask[found][byte_addr[LineOffsetWidth-1:0]] = 1'b1;
    endfunction

    function bit overlaps(axi_txn other);
      foreach (foot_line[k]) begin
        foreach (other.foot_line[j]) begin
          if ((foot_line[k] == other.foot_line[j]) && ((foot_mask[k] & other.foot_mask[j]) != '0)) begin
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction
  endclass

  // ===========================================================================
  // AXI address arithmetic, written from the AXI rules
  // ===========================================================================
  function automatic void beat_addresses(paddr_t addr, int len, int size, axi_burst_e burst,
                                         ref paddr_t beats[$]);
    int     count;
    longint bytes;
    longint wrap_bytes;
    paddr_t aligned;
    paddr_t lower;
    paddr_t current;
    count      = len + 1;
    bytes      = longint'(1) << size;
    wrap_bytes = bytes * count;
    aligned    = addr & ~paddr_t'(bytes - 1);
    lower      = addr & ~paddr_t'(wrap_bytes - 1);
    current    = addr;
    beats.delete();
    for (int beat = 0; beat < count; beat++) begin
      beats.push_back(current);
      if (burst == AxiBurstIncr) begin
        current = aligned + paddr_t'(bytes * (longint'(beat) + 1));
      end else if (burst == AxiBurstWrap) begin
        current = current + paddr_t'(bytes);
        if (current >= lower + paddr_t'(wrap_bytes)) begin
          current = lower;
        end
      end
    end
  endfunction

  // Byte lanes that a beat at this address carries
  function automatic lanes_t beat_lanes(paddr_t addr, int size);
    lanes_t lanes;
    longint bytes;
    paddr_t first;
    paddr_t limit;
    bytes = longint'(1) << size;
    first = addr;
    limit = (addr & ~paddr_t'(bytes - 1)) + paddr_t'(bytes);
    lanes = '0;
    for (paddr_t byte_addr = first; byte_addr < limit; byte_addr++) begin
      lanes[byte_addr[4:0]] = 1'b1;
    end
    return lanes;
  endfunction

  // ===========================================================================
  // Atomic operation on a 64-byte line
  // ===========================================================================
  typedef logic [7:0] byte_t;

  function automatic longint unsigned get_value(line_data_t line, int offset, int count, bit big);
    longint unsigned value;
    value = 0;
    for (int k = 0; k < count; k++) begin
      int weight;
      weight = big ? count - 1 - k : k;
      value |= longint'(line[(offset+k)*8+:8]) << (8 * weight);
    end
    return value;
  endfunction

  function automatic line_data_t put_value(line_data_t line, int offset, int count, bit big,
                                           longint unsigned value);
    line_data_t result;
    result = line;
    for (int k = 0; k < count; k++) begin
      int weight;
      weight = big ? count - 1 - k : k;
      result[(offset+k)*8+:8] = byte_t'(value >> (8 * weight));
    end
    return result;
  endfunction

  function automatic longint signed to_signed(longint unsigned value, int count);
    int shift;
    shift = 64 - 8 * count;
    return longint'(value << shift) >>> shift;
  endfunction

  // kind 0 store, 1 load, 2 swap, 3 compare; size is the outbound size
  function automatic line_data_t atomic_apply(int kind, int func, bit big, int size, int offset,
                                              line_data_t mem, line_data_t operand);
    int              count;
    longint unsigned old_value;
    longint unsigned arg;
    longint unsigned new_value;
    longint unsigned mask;
    line_data_t      result;
    result = mem;
    count  = (kind == 3) ? (1 << size) / 2 : (1 << size);
    if (kind == 2) begin
      for (int k = 0; k < count; k++) begin
        result[(offset+k)*8+:8] = operand[(offset+k)*8+:8];
      end
    end else if (kind == 3) begin
      int base;
      int swap_at;
      bit equal;
      base    = offset - (offset % (2 * count));
      swap_at = (offset == base) ? base + count : base;
      equal   = 1'b1;
      for (int k = 0; k < count; k++) begin
        if (mem[(offset+k)*8+:8] != operand[(offset+k)*8+:8]) begin
          equal = 1'b0;
        end
      end
      if (equal) begin
        for (int k = 0; k < count; k++) begin
          result[(offset+k)*8+:8] = operand[(swap_at+k)*8+:8];
        end
      end
    end else begin
      old_value = get_value(mem, offset, count, big);
      arg       = get_value(operand, offset, count, big);
      mask      = (count == 8) ? '1 : ((64'd1 << (8 * count)) - 1);
      case (func)
        0: new_value = (old_value + arg) & mask;
        1: new_value = old_value & ~arg;
        2: new_value = old_value ^ arg;
        3: new_value = old_value | arg;
        4: new_value = (to_signed(old_value, count) > to_signed(arg, count)) ? old_value : arg;
        5: new_value = (to_signed(old_value, count) < to_signed(arg, count)) ? old_value : arg;
        6: new_value = (old_value > arg) ? old_value : arg;
        default: new_value = (old_value < arg) ? old_value : arg;
      endcase
      result = put_value(mem, offset, count, big, new_value);
    end
    return result;
  endfunction

  // ===========================================================================
  // Behavioural pipeline model records
  // ===========================================================================
  class pipe_op;
    port_req_t  req;
    line_data_t wdata;
    line_strb_t wstrb;
    longint     accept_cycle;
  endclass

  typedef enum int {
    EvOutcome,
    EvCpl,
    EvRelease,
    EvEvict,
    EvFlush,
    EvMergeWake,
    EvWake,
    EvMcpl,
    EvOwnedRelease,
    EvSnoopPark
  } ev_kind_e;

  class model_ev;
    ev_kind_e   kind;
    pipe_op     op;
    int         bank;
    trk_idx_t   trk;
    bit         retry;
    port_cpl_t  cpl;
    line_data_t line;
  endclass

  typedef enum int {
    ParkByTrk,
    ParkByEvict,
    ParkBySet,
    ParkByFlush
  } park_kind_e;

  class park_rec;
    park_kind_e kind;
    trk_idx_t   trk;
    int         bank;
    bit         released;
    longint     since;
  endclass

endpackage
