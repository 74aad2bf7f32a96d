// -----------------------------------------------------------------------------
// dh_csr_counters.sv : per-partition 48-bit event counters
// -----------------------------------------------------------------------------
module dh_csr_counters
  import dh_pkg::*;
#(
    parameter int unsigned NumPartitions = DefaultPartitions
) (
    input  logic        clk,
    input  logic        rst_n,

    // events
    input  perf_event_t tag_csr_perf_t3       [NumBanks],
    input  logic        arb_csr_trk_full      [NumPartitions],

    // register read port
    input  logic        regs_counters_latch,
    input  part_idx_t   regs_counters_part,
    input  logic [2:0]  regs_counters_kind,
    input  logic        regs_counters_hi,
    output logic [31:0] counters_regs_rdata
);

  // ===========================================================================
  // Counter kinds
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned NumKinds   = 5;
  localparam int unsigned KindHit    = 0;
  localparam int unsigned KindMiss   = 1;
  localparam int unsigned KindSnoop  = 2;
  localparam int unsigned KindEvict  = 3;
  localparam int unsigned KindFull   = 4;

  localparam int unsigned DeltaWidth = $clog2(NumBanks + 1);
  localparam int unsigned HiWidth    = CounterWidth - 32;
  // verilog_format: on

  // ===========================================================================
  // Event counts per cycle
  // ===========================================================================
  logic [DeltaWidth-1:0] delta_d [NumPartitions][NumKinds];
  logic [DeltaWidth-1:0] delta_q [NumPartitions][NumKinds];

  always_comb begin
    for (int unsigned n = 0; n < NumPartitions; n++) begin
      for (int unsigned k = 0; k < NumKinds; k++) begin
        delta_d[n][k] = '0;
      end
      // Requester for hits and misses, line owner for snoops and evictions.
      // A miss and the eviction of its victim arrive in one event and may
      // count against two partitions.
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (tag_csr_perf_t3[b].part == part_idx_t'(n)) begin
          delta_d[n][KindHit]   = delta_d[n][KindHit] + DeltaWidth'(tag_csr_perf_t3[b].hit);
          delta_d[n][KindMiss]  = delta_d[n][KindMiss] + DeltaWidth'(tag_csr_perf_t3[b].miss);
        end
        if (tag_csr_perf_t3[b].owner_part == part_idx_t'(n)) begin
          delta_d[n][KindSnoop] = delta_d[n][KindSnoop] + DeltaWidth'(tag_csr_perf_t3[b].snoop);
          delta_d[n][KindEvict] = delta_d[n][KindEvict] + DeltaWidth'(tag_csr_perf_t3[b].evict);
        end
      end
      delta_d[n][KindFull] = DeltaWidth'(arb_csr_trk_full[n]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned n = 0; n < NumPartitions; n++) begin
        for (int unsigned k = 0; k < NumKinds; k++) begin
          delta_q[n][k] <= '0;
        end
      end
    end else begin
      delta_q <= delta_d;
    end
  end

  // ===========================================================================
  // Counters and high-half latches
  // ===========================================================================
  logic [31:0] read_lo [NumPartitions][NumKinds];
  logic [31:0] read_hi [NumPartitions][NumKinds];

  for (genvar n = 0; n < NumPartitions; n++) begin : gen_part
    for (genvar k = 0; k < NumKinds; k++) begin : gen_kind
      localparam part_idx_t Part = n;
      localparam logic [2:0] Kind = k;

      logic [CounterWidth-1:0] count_q;
      logic [  CounterWidth:0] sum;
      logic [HiWidth-1:0]      hi_latch_q;
      logic                    latch_en;

      assign latch_en = regs_counters_latch && !regs_counters_hi && regs_counters_part == Part &&
                        regs_counters_kind == Kind;

      // Saturating count
      assign sum = {1'b0, count_q} + (CounterWidth + 1)'(delta_q[n][k]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else if (delta_q[n][k] != '0) begin
          count_q <= sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hi_latch_q <= '0;
        end else if (latch_en) begin
          hi_latch_q <= count_q[CounterWidth-1:32];
        end
      end

      assign read_lo[n][k] = count_q[31:0];
      assign read_hi[n][k] = 32'(hi_latch_q);
    end
  end

  // ===========================================================================
  // Read mux
  // ===========================================================================
  always_comb begin
    counters_regs_rdata = '0;
    for (int unsigned n = 0; n < NumPartitions; n++) begin
      for (int unsigned k = 0; k < NumKinds; k++) begin
        if (regs_counters_part == part_idx_t'(n) && regs_counters_kind == 3'(k)) begin
          counters_regs_rdata = regs_counters_hi ? read_hi[n][k] : read_lo[n][k];
        end
      end
    end
  end

endmodule
