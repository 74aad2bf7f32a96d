// -----------------------------------------------------------------------------
// tb_util.svh : random source, knobs and shared helpers
// -----------------------------------------------------------------------------

// =============================================================================
// Constants
// =============================================================================
localparam longint Never = 64'sh3fff_ffff_ffff_ffff;
localparam int LineBytesTb = 64;
localparam int HalfPeriodTb = 5;
localparam longint PrunePeriod = 512;

typedef logic [LineWidth-1:0] line_t;
typedef logic [LineBytes-1:0] mask_t;

// =============================================================================
// Random source
// =============================================================================
// xorshift64 with a fixed seed, so a run depends only on +SEED and the design
class tb_rand;
  static logic [63:0] state = 64'h9e37_79b9_7f4a_7c15;

  static function void seed(int unsigned value);
    state = 64'h9e37_79b9_7f4a_7c15 ^ {32'h5bd1_e995, value};
    repeat (8) void'(next());
  endfunction

  static function logic [63:0] next();
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  // 0 .. limit-1
  static function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(next() % 64'(limit));
  endfunction

  static function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + below(high - low + 1);
  endfunction

  static function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  static function line_t line();
    line_t value;
    for (int i = 0; i < LineWidth / 64; i++) value[i*64+:64] = next();
    return value;
  endfunction
endclass

// =============================================================================
// Knobs
// =============================================================================
class tb_cfg;
  // design geometry
  int unsigned num_ports      = DefaultPorts;
  int unsigned num_trackers   = DefaultTrackers;
  int unsigned capacity_kib   = DefaultCapacityKib;
  int unsigned num_partitions = DefaultPartitions;
  int unsigned bank_sets      = 64;

  // engine drivers
  int unsigned valid_gap_max  = 3;
  int unsigned ready_pct      = 80;
  int unsigned max_reads      = 8;
  int unsigned max_writes     = 8;

  // host response timing
  bit          fixed_latency  = 0;
  int unsigned fixed_lat      = 144;
  int unsigned lat_min        = 2;
  int unsigned lat_max        = 40;
  int unsigned arrive_max     = 6;
  int unsigned order_mode     = 0;  // 0 random, 1 GO first, 2 data first

  // host injections, percent
  int unsigned go_i_pct       = 0;
  int unsigned go_err_pct     = 0;
  int unsigned go_err_own_pct = 0;
  int unsigned go_i_own_pct   = 0;
  int unsigned go_err_wr_pct  = 0;
  int unsigned go_err_ev_pct  = 0;
  int unsigned go_m_pct       = 0;
  int unsigned split_pull_pct = 50;
  int unsigned clean_pull_pct = 50;
  int unsigned rdany_s_pct    = 30;

  // D2H credits given back by the host
  int unsigned d2h_init_credits = 32;
  bit          credit_sparse    = 0;
  int unsigned sparse_period    = 24;

  // host CPU
  int unsigned cpu_max_ops    = 4;
  int unsigned cpu_gap_max    = 40;

  // reference model
  bit          allow_rdany    = 0;
  bit          allow_wrcur    = 0;
  int unsigned max_errors     = 1;

  function void derive();
    bank_sets = sets_per_bank(capacity_kib);
  endfunction
endclass

// =============================================================================
// Helpers
// =============================================================================
function automatic string hex_line(line_t value);
  return $sformatf("%0128h", value);
endfunction

function automatic line_addr_t line_of(logic [PaddrWidth-1:0] paddr);
  return paddr[PaddrWidth-1:LineOffsetWidth];
endfunction

function automatic logic [PaddrWidth-1:0] paddr_of(line_addr_t line);
  return {line, 6'd0};
endfunction

// Initial memory contents, a hash of the line address
function automatic line_t initial_line(line_addr_t line);
  line_t       value;
  logic [63:0] mix;
  mix = {18'd0, line} * 64'h9e37_79b9_7f4a_7c15 + 64'h632b_e59b_d9b4_e019;
  for (int i = 0; i < LineWidth / 64; i++) begin
    mix = mix ^ (mix >> 29);
    mix = mix * 64'hbf58_476d_1ce4_e5b9;
    value[i*64+:64] = mix;
  end
  return value;
endfunction

// Address of beat n of an AXI burst
function automatic logic [PaddrWidth-1:0] beat_addr(logic [PaddrWidth-1:0] addr, logic [7:0] len,
                                                    logic [2:0] size, axi_burst_e burst, int beat);
  logic [PaddrWidth-1:0] bytes;
  logic [PaddrWidth-1:0] aligned;
  logic [PaddrWidth-1:0] total;
  logic [PaddrWidth-1:0] lower;
  logic [PaddrWidth-1:0] next;
  bytes   = PaddrWidth'(1) << size;
  aligned = addr & ~(bytes - 1);
  if (beat == 0) return addr;
  next = aligned + PaddrWidth'(beat) * bytes;
  if (burst == AxiBurstWrap) begin
    total = bytes * (PaddrWidth'(len) + 1);
    lower = (addr / total) * total;
    if (next >= lower + total) next = next - total;
  end
  return next;
endfunction

function automatic string mesi_name(mesi_e state);
  case (state)
    MesiI:   return "I";
    MesiS:   return "S";
    MesiE:   return "E";
    default: return "M";
  endcase
endfunction
