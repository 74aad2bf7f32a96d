// -----------------------------------------------------------------------------
// dh_data_bank.sv : one data bank, SECDED RAMs and RMW pipeline
// -----------------------------------------------------------------------------
module dh_data_bank
  import dh_pkg::*;
  import dh_data_ecc_pkg::*;
#(
    parameter int unsigned SetsPerBank = 64
) (
    input  logic        clk,
    input  logic        rst_n,
    input  line_data_t  arb_data_wdata_i,
    input  line_strb_t  arb_data_wstrb_i,
    // The partition and the set bits above SetWidth are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  data_op_t    tag_data_op_t2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fill_write_t mshr_data_fill_f2,
    input  line_data_t  mshr_data_fill_line_f2,
    output port_cpl_t   data_port_cpl_d4,
    output line_data_t  data_port_line_d4,
    output evict_line_t data_evict_line_d4,
    output line_data_t  data_evict_data_d4,
    output line_strb_t  data_evict_strb_d4,
    output ecc_event_t  data_csr_ecc_d4
);

  // ===========================================================================
  // Sizes and stage types
  // ===========================================================================
  localparam int unsigned SetWidth = $clog2(SetsPerBank);
  localparam int unsigned WayLowWidth = $clog2(WaysPerGroup);
  localparam int unsigned RamDepth = SetsPerBank * WaysPerGroup;
  localparam int unsigned RamAddrWidth = SetWidth + WayLowWidth;
  localparam int unsigned NumWords = LineWidth / EccDataWidth;

  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef logic [CodedLineWidth-1:0] coded_line_t;
  typedef logic [EccWidth-1:0] line_check_t;

  typedef struct packed {
    logic       valid;
    data_kind_e kind;
    logic       group;
    ram_addr_t  ram_addr;
    line_addr_t addr;
    port_idx_t  port;
    port_slot_t slot;
    amo_op_t    amo;
    evict_idx_t evict;
    host_id_t   uqid;
    pull_idx_t  pull;
  } stage_t;

  typedef struct packed {
    logic      valid;
    logic      group;
    ram_addr_t ram_addr;
  } write_t;

  function automatic logic reads_ram(data_kind_e kind);
    return (kind == DataReadPort) || (kind == DataWriteRmw) || (kind == DataAtomic) ||
           (kind == DataVictim) || (kind == DataSnoop);
  endfunction

  function automatic logic uses_wdata(data_kind_e kind);
    return (kind == DataWriteRmw) || (kind == DataAtomic) || (kind == DataPull);
  endfunction

  // ===========================================================================
  // Write data copies, I to T2
  // ===========================================================================
  line_data_t wdata_t1_q;
  line_strb_t wstrb_t1_q;
  line_data_t wdata_t2_q;
  line_strb_t wstrb_t2_q;

  // dh_data does not see the op at I, so the copies load every cycle
  always_ff @(posedge clk) begin
    wdata_t1_q <= arb_data_wdata_i;
    wstrb_t1_q <= arb_data_wstrb_i;
    wdata_t2_q <= wdata_t1_q;
    wstrb_t2_q <= wstrb_t1_q;
  end

  // ===========================================================================
  // T2 access and fill write
  // ===========================================================================
  stage_t      stage_t2;
  logic        read_t2;
  logic        write_t2;
  line_check_t write_check_t2;
  ram_addr_t   fill_addr_f2;
  logic        fill_group_f2;
  line_check_t fill_check_f2;

  always_comb begin
    stage_t2          = '0;
    stage_t2.valid    = tag_data_op_t2.valid && (tag_data_op_t2.kind != DataNone);
    stage_t2.kind     = tag_data_op_t2.kind;
    stage_t2.group    = tag_data_op_t2.way[WayWidth-1];
    stage_t2.ram_addr = {tag_data_op_t2.set[SetWidth-1:0], tag_data_op_t2.way[WayLowWidth-1:0]};
    stage_t2.addr     = tag_data_op_t2.addr;
    stage_t2.port     = tag_data_op_t2.port;
    stage_t2.slot     = tag_data_op_t2.slot;
    stage_t2.amo      = tag_data_op_t2.amo;
    stage_t2.evict    = tag_data_op_t2.victim ? tag_data_op_t2.victim_evict : tag_data_op_t2.evict;
    stage_t2.uqid     = tag_data_op_t2.uqid;
    stage_t2.pull     = tag_data_op_t2.pull;
  end

  assign read_t2  = stage_t2.valid && reads_ram(stage_t2.kind);
  assign write_t2 = stage_t2.valid && (stage_t2.kind == DataWriteFull);

  dh_data_line_enc u_write_enc (
      .data (wdata_t2_q),
      .check(write_check_t2)
  );

  assign fill_group_f2 = mshr_data_fill_f2.way[WayWidth-1];
  assign fill_addr_f2 = {
    mshr_data_fill_f2.set[SetWidth-1:0], mshr_data_fill_f2.way[WayLowWidth-1:0]
  };

  dh_data_line_enc u_fill_enc (
      .data (mshr_data_fill_line_f2),
      .check(fill_check_f2)
  );

  // ===========================================================================
  // Way group RAMs
  // ===========================================================================
  write_t                         write_d5_q;
  coded_line_t                    coded_d5_q;
  logic        [NumWayGroups-1:0] group_t2_access;
  logic        [NumWayGroups-1:0] group_fill_access;
  logic        [NumWayGroups-1:0] group_d5_access;
  coded_line_t                    group_rdata       [NumWayGroups];

  for (genvar group = 0; group < NumWayGroups; group++) begin : gen_group
    logic        ram_ce;
    logic        ram_we;
    ram_addr_t   ram_addr;
    coded_line_t ram_wdata;

    assign group_t2_access[group]   = (read_t2 || write_t2) && (stage_t2.group == group[0]);
    assign group_fill_access[group] = mshr_data_fill_f2.valid && (fill_group_f2 == group[0]);
    assign group_d5_access[group]   = write_d5_q.valid && (write_d5_q.group == group[0]);

    // The arbiter keeps the three sources apart, so the order below is only
    // a mux select
    always_comb begin
      ram_ce    = group_t2_access[group] || group_fill_access[group] || group_d5_access[group];
      ram_we    = 1'b1;
      ram_addr  = stage_t2.ram_addr;
      ram_wdata = {write_check_t2, wdata_t2_q};
      if (group_d5_access[group]) begin
        ram_addr  = write_d5_q.ram_addr;
        ram_wdata = coded_d5_q;
      end else if (group_fill_access[group]) begin
        ram_addr  = fill_addr_f2;
        ram_wdata = {fill_check_f2, mshr_data_fill_line_f2};
      end else if (read_t2) begin
        ram_we = 1'b0;
      end
    end

    dh_ram_sp #(
        .Depth(RamDepth),
        .Width(CodedLineWidth)
    ) u_ram (
        .clk  (clk),
        .ce   (ram_ce),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(group_rdata[group])
    );
  end

  // ===========================================================================
  // D1 RAM out and syndrome
  // ===========================================================================
  // The syndrome is formed in D1 because the macro output arrives early in
  // the cycle. This leaves D2 for correction and atomic operand alignment.
  stage_t      stage_d1_q;
  line_data_t  wdata_d1_q;
  line_strb_t  wstrb_d1_q;
  coded_line_t rdata_d1;
  line_check_t syndrome_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_d1_q <= '0;
    end else begin
      stage_d1_q <= stage_t2;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_t2.valid && uses_wdata(stage_t2.kind)) begin
      wdata_d1_q <= wdata_t2_q;
      wstrb_d1_q <= wstrb_t2_q;
    end
  end

  assign rdata_d1 = group_rdata[stage_d1_q.group];

  dh_data_line_enc u_syndrome_enc (
      .data (rdata_d1[LineWidth-1:0]),
      .check(syndrome_d1)
  );

  // ===========================================================================
  // D2 correction and operand alignment
  // ===========================================================================
  stage_t                     stage_d2_q;
  line_data_t                 wdata_d2_q;
  line_strb_t                 wstrb_d2_q;
  line_data_t                 raw_d2_q;
  line_check_t                syndrome_d2_q;
  line_data_t                 corrected_d2;
  logic        [NumWords-1:0] word_ce_d2;
  logic        [NumWords-1:0] word_ue_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_d2_q <= '0;
    end else begin
      stage_d2_q <= stage_d1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_d1_q.valid && uses_wdata(stage_d1_q.kind)) begin
      wdata_d2_q <= wdata_d1_q;
      wstrb_d2_q <= wstrb_d1_q;
    end
    if (stage_d1_q.valid && reads_ram(stage_d1_q.kind)) begin
      raw_d2_q      <= rdata_d1[LineWidth-1:0];
      syndrome_d2_q <= syndrome_d1 ^ rdata_d1[CodedLineWidth-1:LineWidth];
    end
  end

  for (genvar word = 0; word < NumWords; word++) begin : gen_word
    dh_ecc_dec u_dec (
        .data     (raw_d2_q[word*EccDataWidth+:EccDataWidth]),
        .syndrome (syndrome_d2_q[word*EccCheckWidth+:EccCheckWidth]),
        .corrected(corrected_d2[word*EccDataWidth+:EccDataWidth]),
        .ce       (word_ce_d2[word]),
        .ue       (word_ue_d2[word])
    );
  end

  // Atomic ALU
  logic       amo_write_d4;
  line_data_t amo_line_d4;
  line_strb_t amo_strb_d4;

  dh_amo u_amo (
      .clk              (clk),
      .rst_n            (rst_n),
      .data_amo_valid_d2(stage_d2_q.valid && (stage_d2_q.kind == DataAtomic)),
      .data_amo_op_d2   (stage_d2_q.amo),
      .data_amo_line_d2 (corrected_d2),
      .data_amo_wdata_d2(wdata_d2_q),
      .amo_data_write_d4(amo_write_d4),
      .amo_data_line_d4 (amo_line_d4),
      .amo_data_strb_d4 (amo_strb_d4)
  );

  // ===========================================================================
  // D3 line out
  // ===========================================================================
  stage_t     stage_d3_q;
  line_data_t wdata_d3_q;
  line_strb_t wstrb_d3_q;
  line_data_t line_d3_q;
  logic       ce_d3_q;
  logic       ue_d3_q;
  logic       read_d3;
  line_data_t merged_d3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_d3_q <= '0;
      ce_d3_q    <= 1'b0;
      ue_d3_q    <= 1'b0;
    end else begin
      stage_d3_q <= stage_d2_q;
      ce_d3_q    <= stage_d2_q.valid && reads_ram(stage_d2_q.kind) && (|word_ce_d2);
      ue_d3_q    <= stage_d2_q.valid && reads_ram(stage_d2_q.kind) && (|word_ue_d2);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_d2_q.valid && uses_wdata(stage_d2_q.kind)) begin
      wdata_d3_q <= wdata_d2_q;
      wstrb_d3_q <= wstrb_d2_q;
    end
    if (stage_d2_q.valid && reads_ram(stage_d2_q.kind)) begin
      line_d3_q <= corrected_d2;
    end
  end

  assign read_d3 = stage_d3_q.valid && reads_ram(stage_d3_q.kind);

  // Partial write bytes
  always_comb begin
    for (int unsigned lane = 0; lane < LineBytes; lane++) begin
      merged_d3[lane*8+:8] = wstrb_d3_q[lane] ? wdata_d3_q[lane*8+:8] : line_d3_q[lane*8+:8];
    end
  end

  // ===========================================================================
  // D4 outputs
  // ===========================================================================
  // One line register serves the port, the eviction storage and the D4 merge:
  // the read line, the old line of an atomic, a partial write already merged,
  // or the pull data.
  line_data_t       line_d4_q;
  write_t           write_d4_q;
  logic             atomic_d4_q;
  logic             pull_d3;
  logic             cpl_valid_d3;
  logic             cpl_has_data_d3;
  logic             evict_valid_d3;
  evict_line_kind_e evict_kind_d3;
  logic             write_valid_d3;

  assign pull_d3 = stage_d3_q.valid && (stage_d3_q.kind == DataPull);
  assign cpl_valid_d3    = stage_d3_q.valid && (stage_d3_q.kind inside
                           {DataReadPort, DataWriteFull, DataWriteRmw, DataAtomic});
  assign cpl_has_data_d3 = (stage_d3_q.kind == DataReadPort) ||
                           ((stage_d3_q.kind == DataAtomic) && (stage_d3_q.amo.kind != AmoStore));
  assign evict_valid_d3  = stage_d3_q.valid && (stage_d3_q.kind inside
                           {DataVictim, DataSnoop, DataPull});
  assign evict_kind_d3   = (stage_d3_q.kind == DataSnoop) ? EvictLineSnoop :
                           (stage_d3_q.kind == DataPull)  ? EvictLinePull  : EvictLineVictim;

  // An uncorrectable error leaves the stored code word in place
  assign write_valid_d3  = stage_d3_q.valid && !ue_d3_q &&
                           (stage_d3_q.kind inside {DataWriteRmw, DataAtomic});

  always_ff @(posedge clk) begin
    if (pull_d3) begin
      line_d4_q          <= wdata_d3_q;
      data_evict_strb_d4 <= wstrb_d3_q;
    end else if (read_d3) begin
      line_d4_q          <= (stage_d3_q.kind == DataWriteRmw) ? merged_d3 : line_d3_q;
      data_evict_strb_d4 <= '1;
    end
  end

  assign data_port_line_d4  = line_d4_q;
  assign data_evict_data_d4 = line_d4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_port_cpl_d4   <= '0;
      data_evict_line_d4 <= '0;
      data_csr_ecc_d4    <= '0;
      write_d4_q         <= '0;
      atomic_d4_q        <= 1'b0;
    end else begin
      // Completion
      data_port_cpl_d4.valid    <= cpl_valid_d3;
      data_port_cpl_d4.port     <= stage_d3_q.port;
      data_port_cpl_d4.slot     <= stage_d3_q.slot;
      data_port_cpl_d4.resp     <= ue_d3_q ? AxiRespSlvErr : AxiRespOkay;
      data_port_cpl_d4.has_data <= cpl_has_data_d3;

      // Eviction storage
      data_evict_line_d4.valid  <= evict_valid_d3;
      data_evict_line_d4.kind   <= evict_kind_d3;
      data_evict_line_d4.evict  <= stage_d3_q.evict;
      data_evict_line_d4.pull   <= stage_d3_q.pull;
      data_evict_line_d4.uqid   <= stage_d3_q.uqid;

      // Error report
      data_csr_ecc_d4.ce        <= ce_d3_q;
      data_csr_ecc_d4.ue        <= ue_d3_q;
      data_csr_ecc_d4.addr      <= stage_d3_q.addr;

      // Write-back
      write_d4_q.valid          <= write_valid_d3;
      write_d4_q.group          <= stage_d3_q.group;
      write_d4_q.ram_addr       <= stage_d3_q.ram_addr;
      atomic_d4_q               <= (stage_d3_q.kind == DataAtomic);
    end
  end

  // ===========================================================================
  // D4 merge and encode
  // ===========================================================================
  line_data_t  write_line_d4;
  line_check_t write_check_d4;

  always_comb begin
    write_line_d4 = line_d4_q;
    if (atomic_d4_q) begin
      for (int unsigned lane = 0; lane < LineBytes; lane++) begin
        if (amo_strb_d4[lane]) begin
          write_line_d4[lane*8+:8] = amo_line_d4[lane*8+:8];
        end
      end
    end
  end

  dh_data_line_enc u_rmw_enc (
      .data (write_line_d4),
      .check(write_check_d4)
  );

  // ===========================================================================
  // D5 RAM write
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_d5_q <= '0;
    end else begin
      write_d5_q.valid    <= write_d4_q.valid && (!atomic_d4_q || amo_write_d4);
      write_d5_q.group    <= write_d4_q.group;
      write_d5_q.ram_addr <= write_d4_q.ram_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (write_d4_q.valid) begin
      coded_d5_q <= {write_check_d4, write_line_d4};
    end
  end

endmodule
