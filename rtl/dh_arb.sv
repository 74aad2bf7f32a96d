// -----------------------------------------------------------------------------
// dh_arb.sv : lookup-lane arbiter, credits and data-port schedule
// -----------------------------------------------------------------------------
module dh_arb
  import dh_pkg::*;
#(
    parameter int unsigned NumPorts      = DefaultPorts,
    parameter int unsigned NumPartitions = DefaultPartitions,
    parameter int unsigned NumTrackers   = DefaultTrackers
) (
    input  logic                 clk,
    // rst_n also disables the bound assertions
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // engine ports
    input  logic                 port_arb_req_valid [     NumPorts],
    input  port_req_t            port_arb_req       [     NumPorts],
    input  line_data_t           port_arb_req_wdata [     NumPorts],
    input  line_strb_t           port_arb_req_wstrb [     NumPorts],
    output logic                 arb_port_req_ready [     NumPorts],
    // snoops and flush
    input  pipe_op_t             snp_arb_op         [     NumBanks],
    output logic                 arb_snp_ready      [     NumBanks],
    input  pipe_op_t             csr_arb_flush_op,
    output logic                 arb_csr_flush_ready,
    // fill lane
    input  logic                 mshr_arb_fill_req  [     NumBanks],
    input  logic                 mshr_arb_fill_group[     NumBanks],
    output logic                 arb_mshr_fill_grant[     NumBanks],
    // I stage
    output pipe_op_t             arb_tag_op_i       [     NumBanks],
    output line_data_t           arb_data_wdata_i   [     NumBanks],
    output line_strb_t           arb_data_wstrb_i   [     NumBanks],
    // credits and configuration
    input  outcome_t             tag_outcome_t3     [     NumBanks],
    input  credit_return_t       mshr_arb_credit    [   NumBanks+1],
    input  part_idx_t            csr_arb_port_part  [     NumPorts],
    input  logic           [7:0] csr_arb_port_weight[     NumPorts],
    input  part_cfg_t            csr_arb_part_cfg   [NumPartitions],
    output logic                 arb_csr_trk_full   [NumPartitions]
);

  localparam int unsigned InterlockDepth = 8;
  localparam int unsigned PartSelWidth = (NumPartitions > 1) ? $clog2(NumPartitions) : 1;

  // ===========================================================================
  // Per-port request decode
  // ===========================================================================
  logic       [   BankWidth-1:0] port_bank         [NumPorts];
  part_idx_t                     port_part         [NumPorts];
  logic       [NumWayGroups-1:0] port_groups       [NumPorts];
  logic       [    NumPorts-1:0] port_needs_credit;
  logic       [    NumPorts-1:0] port_interlock;
  logic       [    NumPorts-1:0] port_has_deficit;
  logic                          hist_valid        [NumBanks] [InterlockDepth];
  line_addr_t                    hist_addr         [NumBanks] [InterlockDepth];
  way_mask_t                     part_mask;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_bank[p] = port_arb_req[p].addr[BankWidth-1:0];
      port_part[p] = (int'(csr_arb_port_part[p]) < NumPartitions) ? csr_arb_port_part[p] : '0;
      part_mask    = csr_arb_part_cfg[PartSelWidth'(port_part[p])].way_mask;
      port_groups[p] = {|part_mask[NumWays-1:WaysPerGroup], |part_mask[WaysPerGroup-1:0]};
      if (port_arb_req[p].both_groups || (part_mask == '0)) begin
        port_groups[p] = '1;
      end
      port_needs_credit[p] = !port_arb_req[p].replay &&
                             ((port_arb_req[p].kind == OpRead) ||
                              (port_arb_req[p].kind == OpWrite) ||
                              (port_arb_req[p].kind == OpAtomic));
      port_interlock[p] = 1'b0;
      for (int k = 0; k < InterlockDepth; k++) begin
        port_interlock[p] = port_interlock[p] |
                            (hist_valid[port_bank[p]][k] &&
                             hist_addr[port_bank[p]][k] == port_arb_req[p].addr);
      end
    end
  end

  // ===========================================================================
  // Credits
  // ===========================================================================
  logic [NumPorts-1:0] port_wait;
  logic [NumPorts-1:0] port_take;
  logic [NumPorts-1:0] port_permit;
  logic [NumPorts-1:0] port_credit_ok;
  logic [NumPorts-1:0] port_hold;
  logic [NumPorts-1:0] port_accept;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_wait[p]      = port_arb_req_valid[p] && port_needs_credit[p];
      port_take[p]      = port_accept[p] && port_needs_credit[p];
      port_credit_ok[p] = !port_needs_credit[p] || port_permit[p];
      port_hold[p]      = port_arb_req_valid[p] && port_credit_ok[p];
    end
  end

  dh_arb_credit #(
      .NumPorts     (NumPorts),
      .NumPartitions(NumPartitions),
      .NumTrackers  (NumTrackers)
  ) u_credit (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_wait          (port_wait),
      .port_part          (port_part),
      .csr_arb_port_weight(csr_arb_port_weight),
      .port_take          (port_take),
      .port_permit        (port_permit),
      .arb_tag_op_i       (arb_tag_op_i),
      .tag_outcome_t3     (tag_outcome_t3),
      .mshr_arb_credit    (mshr_arb_credit),
      .csr_arb_part_cfg   (csr_arb_part_cfg),
      .arb_csr_trk_full   (arb_csr_trk_full)
  );

  // ===========================================================================
  // Weighted round-robin
  // ===========================================================================
  dh_arb_wrr #(
      .NumPorts(NumPorts)
  ) u_wrr (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_arb_port_weight(csr_arb_port_weight),
      .port_hold          (port_hold),
      .port_accept        (port_accept),
      .port_has_deficit   (port_has_deficit)
  );

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic                flush_ready_bank[NumBanks];
  logic [NumPorts-1:0] port_accept_bank[NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [NumPorts-1:0] port_present;
    logic                flush_present;

    always_comb begin
      for (int p = 0; p < NumPorts; p++) begin
        port_present[p] = port_arb_req_valid[p] && !port_interlock[p] &&
                          port_bank[p] == BankWidth'(b);
      end
    end

    assign flush_present = csr_arb_flush_op.valid &&
                           csr_arb_flush_op.addr[BankWidth-1:0] == BankWidth'(b);

    dh_arb_bank #(
        .NumPorts      (NumPorts),
        .InterlockDepth(InterlockDepth)
    ) u_bank (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_req         (port_arb_req),
        .port_wdata       (port_arb_req_wdata),
        .port_wstrb       (port_arb_req_wstrb),
        .port_present     (port_present),
        .port_groups      (port_groups),
        .port_part        (port_part),
        .port_credit_ok   (port_credit_ok),
        .port_needs_credit(port_needs_credit),
        .port_has_deficit (port_has_deficit),
        .port_accept      (port_accept_bank[b]),
        .snp_op           (snp_arb_op[b]),
        .snp_ready        (arb_snp_ready[b]),
        .flush_op         (csr_arb_flush_op),
        .flush_present    (flush_present),
        .flush_ready      (flush_ready_bank[b]),
        .fill_req         (mshr_arb_fill_req[b]),
        .fill_group       (mshr_arb_fill_group[b]),
        .fill_grant       (arb_mshr_fill_grant[b]),
        .hist_valid       (hist_valid[b]),
        .hist_addr        (hist_addr[b]),
        .op_i             (arb_tag_op_i[b]),
        .wdata_i          (arb_data_wdata_i[b]),
        .wstrb_i          (arb_data_wstrb_i[b])
    );
  end

  always_comb begin
    arb_csr_flush_ready = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      arb_csr_flush_ready = arb_csr_flush_ready | flush_ready_bank[b];
    end
    port_accept = '0;
    for (int b = 0; b < NumBanks; b++) begin
      port_accept = port_accept | port_accept_bank[b];
    end
    for (int p = 0; p < NumPorts; p++) begin
      arb_port_req_ready[p] = port_accept[p];
    end
  end

endmodule
