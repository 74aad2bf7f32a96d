// -----------------------------------------------------------------------------
// tb_arb_if.sv : clock, watchdog and pins of the arbiter benches
// -----------------------------------------------------------------------------
interface tb_arb_if #(
    parameter int NumPorts      = dh_pkg::DefaultPorts,
    parameter int NumPartitions = dh_pkg::DefaultPartitions,
    parameter int MaxCycles     = 100000
);
  import dh_pkg::*;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================
  logic clk;
  // rst_n also disables the arbiter's bound assertions
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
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

  // ===========================================================================
  // Arbiter pins
  // ===========================================================================
  logic                 port_arb_req_valid [     NumPorts];
  port_req_t            port_arb_req       [     NumPorts];
  line_data_t           port_arb_req_wdata [     NumPorts];
  line_strb_t           port_arb_req_wstrb [     NumPorts];
  logic                 arb_port_req_ready [     NumPorts];
  pipe_op_t             snp_arb_op         [     NumBanks];
  logic                 arb_snp_ready      [     NumBanks];
  pipe_op_t             csr_arb_flush_op;
  logic                 arb_csr_flush_ready;
  logic                 mshr_arb_fill_req  [     NumBanks];
  logic                 mshr_arb_fill_group[     NumBanks];
  logic                 arb_mshr_fill_grant[     NumBanks];
  pipe_op_t             arb_tag_op_i       [     NumBanks];
  line_data_t           arb_data_wdata_i   [     NumBanks];
  line_strb_t           arb_data_wstrb_i   [     NumBanks];
  outcome_t             tag_outcome_t3     [     NumBanks];
  credit_return_t       mshr_arb_credit    [   NumBanks+1];
  part_idx_t            csr_arb_port_part  [     NumPorts];
  logic           [7:0] csr_arb_port_weight[     NumPorts];
  part_cfg_t            part_cfg           [NumPartitions];
  logic                 arb_csr_trk_full   [NumPartitions];

  // ===========================================================================
  // Idle inputs
  // ===========================================================================
  // Every port at weight 1 in partition 0, no snoop, fill, outcome, credit
  // return or flush, and every partition with all ways
  task automatic idle();
    for (int p = 0; p < NumPorts; p++) begin
      port_arb_req_valid[p]  = 1'b0;
      port_arb_req[p]        = '0;
      port_arb_req_wdata[p]  = '0;
      port_arb_req_wstrb[p]  = '0;
      csr_arb_port_part[p]   = '0;
      csr_arb_port_weight[p] = 8'd1;
    end
    for (int b = 0; b < NumBanks; b++) begin
      snp_arb_op[b]          = '0;
      mshr_arb_fill_req[b]   = 1'b0;
      mshr_arb_fill_group[b] = 1'b0;
      tag_outcome_t3[b]      = '0;
    end
    for (int r = 0; r <= NumBanks; r++) begin
      mshr_arb_credit[r] = '0;
    end
    for (int n = 0; n < NumPartitions; n++) begin
      part_cfg[n]          = '0;
      part_cfg[n].way_mask = '1;
    end
    csr_arb_flush_op = '0;
  endtask

endinterface
