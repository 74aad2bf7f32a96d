// -----------------------------------------------------------------------------
// dh_top.sv : CXL.cache device coherency agent top level
// -----------------------------------------------------------------------------
module dh_top
  import dh_pkg::*;
#(
    parameter int unsigned NumPorts      = DefaultPorts,
    parameter int unsigned NumTrackers   = DefaultTrackers,
    parameter int unsigned CapacityKib   = DefaultCapacityKib,
    parameter int unsigned NumPartitions = DefaultPartitions
) (
    input  logic                    clk,
    input  logic                    rst_n,

    // engine ports
    input  logic     [NumPorts-1:0] eng_awvalid,
    output logic     [NumPorts-1:0] eng_awready,
    input  axi_aw_t  [NumPorts-1:0] eng_aw,
    input  logic     [NumPorts-1:0] eng_wvalid,
    output logic     [NumPorts-1:0] eng_wready,
    input  axi_w_t   [NumPorts-1:0] eng_w,
    output logic     [NumPorts-1:0] eng_bvalid,
    input  logic     [NumPorts-1:0] eng_bready,
    output axi_b_t   [NumPorts-1:0] eng_b,
    input  logic     [NumPorts-1:0] eng_arvalid,
    output logic     [NumPorts-1:0] eng_arready,
    input  axi_ar_t  [NumPorts-1:0] eng_ar,
    output logic     [NumPorts-1:0] eng_rvalid,
    input  logic     [NumPorts-1:0] eng_rready,
    output axi_r_t   [NumPorts-1:0] eng_r,

    // host channels
    output logic                    d2h_req_valid,
    output d2h_req_t                d2h_req,
    input  logic                    d2h_req_credit_return,
    output logic                    d2h_rsp_valid,
    output d2h_rsp_t                d2h_rsp,
    input  logic                    d2h_rsp_credit_return,
    output logic                    d2h_data_valid,
    output d2h_data_t               d2h_data,
    input  logic                    d2h_data_credit_return,
    input  logic                    h2d_req_valid,
    input  h2d_req_t                h2d_req,
    output logic                    h2d_req_credit_return,
    input  logic                    h2d_rsp_valid,
    input  h2d_rsp_t                h2d_rsp,
    output logic                    h2d_rsp_credit_return,
    input  logic                    h2d_data_valid,
    input  h2d_data_t               h2d_data,
    output logic                    h2d_data_credit_return,

    // APB4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic             [11:0] apb_paddr,
    input  logic             [31:0] apb_pwdata,
    input  logic              [3:0] apb_pstrb,
    input  logic              [2:0] apb_pprot,
    output logic                    apb_pready,
    output logic             [31:0] apb_prdata,
    output logic                    apb_pslverr,
    output logic                    irq
);

  // ===========================================================================
  // Parameter ranges
  // ===========================================================================
  if (NumPorts < MinPorts || NumPorts > MaxPorts) begin : g_bad_ports
    $error("NumPorts out of range");
  end
  if (NumTrackers < MinTrackers || NumTrackers > MaxTrackers) begin : g_bad_trackers
    $error("NumTrackers out of range");
  end
  if (CapacityKib < MinCapacityKib || CapacityKib > MaxCapacityKib) begin : g_bad_capacity
    $error("CapacityKib out of range");
  end
  if (NumPartitions < 1 || NumPartitions > MaxPartitions) begin : g_bad_partitions
    $error("NumPartitions out of range");
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_n_sync;

  dh_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // unit reset stages
  // Each unit instance takes its reset from a flop of its own, cleared by the
  // synchronizer. The release then starts at one flop per unit and reaches
  // the unit's reset tree one cycle after the synchronizer, on a path that the
  // unit's own run times with recovery and removal checks.
  logic rst_n_port  [NumPorts];
  logic rst_n_arb;
  logic rst_n_tag;
  logic rst_n_data;
  logic rst_n_mshr;
  logic rst_n_d2hreq;
  logic rst_n_h2drx;
  logic rst_n_snp;
  logic rst_n_evict;
  logic rst_n_csr;

  for (genvar p = 0; p < NumPorts; p++) begin : g_rst_port
    dh_rst_stage u_rst_stage (
        .clk       (clk),
        .rst_n_sync(rst_n_sync),
        .rst_n_unit(rst_n_port[p])
    );
  end

  dh_rst_stage u_rst_arb (
      .clk       (clk),
      .rst_n_sync(rst_n_sync),
      .rst_n_unit(rst_n_arb)
  );

  dh_rst_stage u_rst_tag (
      .clk       (clk),
      .rst_n_sync(rst_n_sync),
      .rst_n_unit(rst_n_tag)
  );

  dh_rst_stage u_rst_data (
      .clk       (clk),
      .rst_n_sync(rst_n_sync),
      .rst_n_unit(rst_n_data)
  );

  dh_rst_stage u_rst_mshr (
      .clk       (clk),
      .rst_n_sync(rst_n_sync),
      .rst_n_unit(rst_n_mshr)
  );

  dh_rst_stage u_rst_d2hreq (
      .clk       (clk),
      .rst_n_sync(rst_n_sync),
      .rst_n_unit(rst_n_d2hreq)
  );

  dh_rst_stage u_rst_h2drx (
      .clk       (clk),
      .rst_n_sync(rst_n_sync),
      .rst_n_unit(rst_n_h2drx)
  );

  dh_rst_stage u_rst_snp (
      .clk       (clk),
      .rst_n_sync(rst_n_sync),
      .rst_n_unit(rst_n_snp)
  );

  dh_rst_stage u_rst_evict (
      .clk       (clk),
      .rst_n_sync(rst_n_sync),
      .rst_n_unit(rst_n_evict)
  );

  dh_rst_stage u_rst_csr (
      .clk       (clk),
      .rst_n_sync(rst_n_sync),
      .rst_n_unit(rst_n_csr)
  );

  // ===========================================================================
  // Unit interconnect
  // ===========================================================================
  // ports and arbiter
  logic           port_arb_req_valid     [NumPorts];
  port_req_t      port_arb_req           [NumPorts];
  line_data_t     port_arb_req_wdata     [NumPorts];
  line_strb_t     port_arb_req_wstrb     [NumPorts];
  logic           arb_port_req_ready     [NumPorts];
  port_credit_t   port_mshr_cpl_credit   [NumPorts];
  port_head_t     port_tag_head          [NumPorts];

  // lookup lane
  pipe_op_t       arb_tag_op_i           [NumBanks];
  line_data_t     arb_data_wdata_i       [NumBanks];
  line_strb_t     arb_data_wstrb_i       [NumBanks];
  outcome_t       tag_outcome_t3         [NumBanks];
  perf_event_t    tag_csr_perf_t3        [NumBanks];
  data_op_t       tag_data_op_t2         [NumBanks];
  trk_alloc_t     tag_mshr_alloc_t3      [NumBanks];
  evict_alloc_t   tag_evict_alloc_t3     [NumBanks];
  evict_snoop_t   tag_evict_snoop_t3     [NumBanks];
  trk_lookup_t    mshr_tag_lookup_t2     [NumBanks];
  trk_offer2_t    mshr_tag_offer         [NumBanks];
  evict_lookup_t  evict_tag_lookup_t2    [NumBanks];
  evict_offer2_t  evict_tag_offer        [NumBanks];
  pull_offer2_t   evict_tag_pull_offer   [NumBanks];
  port_head_t     port_tag_head_all      [MaxPorts];

  // snoops and flushes
  pipe_op_t       snp_arb_op             [NumBanks];
  logic           arb_snp_ready          [NumBanks];
  pipe_op_t       csr_arb_flush_op;
  logic           arb_csr_flush_ready;
  logic           csr_tag_flush_hold;
  line_addr_t     csr_tag_flush_addr;

  // fill lane
  logic           mshr_arb_fill_req      [NumBanks];
  logic           mshr_arb_fill_group    [NumBanks];
  logic           arb_mshr_fill_grant    [NumBanks];
  fill_write_t    mshr_data_fill_f2      [NumBanks];
  line_data_t     mshr_data_fill_line_f2 [NumBanks];
  fill_state_t    mshr_tag_fill_f2       [NumBanks];

  // data returns
  port_cpl_t      data_port_cpl_d4       [NumBanks];
  line_data_t     data_port_line_d4      [NumBanks];
  evict_line_t    data_evict_line_d4     [NumBanks];
  line_data_t     data_evict_data_d4     [NumBanks];
  line_strb_t     data_evict_strb_d4     [NumBanks];
  ecc_event_t     data_csr_ecc_d4        [NumBanks];

  // trackers
  trk_wake_t      mshr_port_wake;
  port_cpl_t      mshr_port_cpl;
  line_data_t     mshr_port_cpl_line;
  trk_release_t   mshr_rel_trk           [NumBanks];
  credit_return_t mshr_arb_credit        [NumBanks+1];
  logic           mshr_d2h_req_valid     [NumBanks];
  d2h_req_t       mshr_d2h_req           [NumBanks];
  logic           d2h_mshr_req_ready     [NumBanks];
  trk_status_t    mshr_h2drx_status      [NumTrackers];
  logic           mshr_csr_trk_live      [NumTrackers];
  logic           mshr_csr_flush_done;
  pull_done_t     evict_mshr_pull_done;
  pull_done_t     mshr_evict_pull_cancel;

  // secondary merges
  trk_merge_t     tag_mshr_merge_t3      [NumBanks];
  trk_member_t    mshr_tag_member_t2     [NumBanks];
  merge_wake_t    mshr_port_merge_wake;
  merge_back_t    port_mshr_back         [NumPorts];

  // host receive
  trk_go_t        h2drx_mshr_go;
  trk_data_t      h2drx_mshr_data;
  line_data_t     h2drx_mshr_data_line;
  evict_rsp_t     h2drx_evict_rsp;
  proto_err_t     h2drx_csr_proto;

  // evictions
  logic           evict_d2h_req_valid;
  d2h_req_t       evict_d2h_req;
  logic           d2h_evict_req_ready;
  evict_status_t  evict_h2drx_status     [NumEvictEntries];
  evict_release_t evict_rel;
  logic           evict_csr_empty;
  logic           evict_csr_drop;

  // configuration
  part_idx_t      csr_arb_port_part      [NumPorts];
  logic     [7:0] csr_arb_port_weight    [NumPorts];
  part_cfg_t      csr_part_cfg           [NumPartitions];
  logic           arb_csr_trk_full       [NumPartitions];
  logic           csr_port_flush_done;

  // ===========================================================================
  // Engine ports
  // ===========================================================================
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    dh_port #(
        .PortIndex(p)
    ) u_port (
        .clk                (clk),
        .rst_n              (rst_n_port[p]),
        .eng_awvalid        (eng_awvalid[p]),
        .eng_awready        (eng_awready[p]),
        .eng_aw             (eng_aw[p]),
        .eng_wvalid         (eng_wvalid[p]),
        .eng_wready         (eng_wready[p]),
        .eng_w              (eng_w[p]),
        .eng_bvalid         (eng_bvalid[p]),
        .eng_bready         (eng_bready[p]),
        .eng_b              (eng_b[p]),
        .eng_arvalid        (eng_arvalid[p]),
        .eng_arready        (eng_arready[p]),
        .eng_ar             (eng_ar[p]),
        .eng_rvalid         (eng_rvalid[p]),
        .eng_rready         (eng_rready[p]),
        .eng_r              (eng_r[p]),
        .port_arb_req_valid (port_arb_req_valid[p]),
        .port_arb_req       (port_arb_req[p]),
        .port_arb_req_wdata (port_arb_req_wdata[p]),
        .port_arb_req_wstrb (port_arb_req_wstrb[p]),
        .arb_port_req_ready (arb_port_req_ready[p]),
        .tag_outcome_t3     (tag_outcome_t3),
        .data_port_cpl_d4   (data_port_cpl_d4),
        .data_port_line_d4  (data_port_line_d4),
        .mshr_port_cpl      (mshr_port_cpl),
        .mshr_port_cpl_line (mshr_port_cpl_line),
        .port_mshr_cpl_credit(port_mshr_cpl_credit[p]),
        .mshr_port_wake     (mshr_port_wake),
        .mshr_port_merge_wake(mshr_port_merge_wake),
        .port_mshr_back     (port_mshr_back[p]),
        .mshr_rel_trk       (mshr_rel_trk),
        .evict_rel          (evict_rel),
        .csr_port_flush_done(csr_port_flush_done),
        .port_tag_head      (port_tag_head[p])
    );
  end

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  dh_arb #(
      .NumPorts     (NumPorts),
      .NumPartitions(NumPartitions),
      .NumTrackers  (NumTrackers)
  ) u_arb (
      .clk                (clk),
      .rst_n              (rst_n_arb),
      .port_arb_req_valid (port_arb_req_valid),
      .port_arb_req       (port_arb_req),
      .port_arb_req_wdata (port_arb_req_wdata),
      .port_arb_req_wstrb (port_arb_req_wstrb),
      .arb_port_req_ready (arb_port_req_ready),
      .snp_arb_op         (snp_arb_op),
      .arb_snp_ready      (arb_snp_ready),
      .csr_arb_flush_op   (csr_arb_flush_op),
      .arb_csr_flush_ready(arb_csr_flush_ready),
      .mshr_arb_fill_req  (mshr_arb_fill_req),
      .mshr_arb_fill_group(mshr_arb_fill_group),
      .arb_mshr_fill_grant(arb_mshr_fill_grant),
      .arb_tag_op_i       (arb_tag_op_i),
      .arb_data_wdata_i   (arb_data_wdata_i),
      .arb_data_wstrb_i   (arb_data_wstrb_i),
      .tag_outcome_t3     (tag_outcome_t3),
      .mshr_arb_credit    (mshr_arb_credit),
      .csr_arb_port_part  (csr_arb_port_part),
      .csr_arb_port_weight(csr_arb_port_weight),
      .csr_arb_part_cfg   (csr_part_cfg),
      .arb_csr_trk_full   (arb_csr_trk_full)
  );

  // ===========================================================================
  // Tag pipelines
  // ===========================================================================
  // Ports beyond NumPorts report no head
  always_comb begin
    for (int unsigned p = 0; p < MaxPorts; p++) begin
      port_tag_head_all[p] = '0;
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_tag_head_all[p] = port_tag_head[p];
    end
  end

  dh_tag #(
      .NumPartitions(NumPartitions),
      .CapacityKib  (CapacityKib)
  ) u_tag (
      .clk                 (clk),
      .rst_n               (rst_n_tag),
      .arb_tag_op_i        (arb_tag_op_i),
      .csr_tag_part_cfg    (csr_part_cfg),
      .csr_tag_flush_hold  (csr_tag_flush_hold),
      .csr_tag_flush_addr  (csr_tag_flush_addr),
      .mshr_tag_lookup_t2  (mshr_tag_lookup_t2),
      .mshr_tag_member_t2  (mshr_tag_member_t2),
      .mshr_tag_offer      (mshr_tag_offer),
      .evict_tag_lookup_t2 (evict_tag_lookup_t2),
      .evict_tag_offer     (evict_tag_offer),
      .evict_tag_pull_offer(evict_tag_pull_offer),
      .mshr_tag_fill_f2    (mshr_tag_fill_f2),
      .port_tag_head       (port_tag_head_all),
      .tag_data_op_t2      (tag_data_op_t2),
      .tag_mshr_alloc_t3   (tag_mshr_alloc_t3),
      .tag_mshr_merge_t3   (tag_mshr_merge_t3),
      .tag_evict_alloc_t3  (tag_evict_alloc_t3),
      .tag_evict_snoop_t3  (tag_evict_snoop_t3),
      .tag_outcome_t3      (tag_outcome_t3),
      .tag_csr_perf_t3     (tag_csr_perf_t3)
  );

  // ===========================================================================
  // Data arrays
  // ===========================================================================
  dh_data #(
      .CapacityKib(CapacityKib)
  ) u_data (
      .clk                   (clk),
      .rst_n                 (rst_n_data),
      .arb_data_wdata_i      (arb_data_wdata_i),
      .arb_data_wstrb_i      (arb_data_wstrb_i),
      .tag_data_op_t2        (tag_data_op_t2),
      .mshr_data_fill_f2     (mshr_data_fill_f2),
      .mshr_data_fill_line_f2(mshr_data_fill_line_f2),
      .data_port_cpl_d4      (data_port_cpl_d4),
      .data_port_line_d4     (data_port_line_d4),
      .data_evict_line_d4    (data_evict_line_d4),
      .data_evict_data_d4    (data_evict_data_d4),
      .data_evict_strb_d4    (data_evict_strb_d4),
      .data_csr_ecc_d4       (data_csr_ecc_d4)
  );

  // ===========================================================================
  // Trackers
  // ===========================================================================
  dh_mshr #(
      .NumTrackers  (NumTrackers),
      .NumPorts     (NumPorts),
      .NumPartitions(NumPartitions),
      .CapacityKib  (CapacityKib)
  ) u_mshr (
      .clk                   (clk),
      .rst_n                 (rst_n_mshr),
      .arb_tag_op_i          (arb_tag_op_i),
      .mshr_tag_lookup_t2    (mshr_tag_lookup_t2),
      .mshr_tag_offer        (mshr_tag_offer),
      .tag_mshr_alloc_t3     (tag_mshr_alloc_t3),
      .tag_outcome_t3        (tag_outcome_t3),
      .h2drx_mshr_go         (h2drx_mshr_go),
      .h2drx_mshr_data       (h2drx_mshr_data),
      .h2drx_mshr_data_line  (h2drx_mshr_data_line),
      .h2drx_evict_rsp       (h2drx_evict_rsp),
      .mshr_h2drx_status     (mshr_h2drx_status),
      .tag_mshr_merge_t3     (tag_mshr_merge_t3),
      .mshr_tag_member_t2    (mshr_tag_member_t2),
      .mshr_port_merge_wake  (mshr_port_merge_wake),
      .port_mshr_back        (port_mshr_back),
      .mshr_d2h_req_valid    (mshr_d2h_req_valid),
      .mshr_d2h_req          (mshr_d2h_req),
      .d2h_mshr_req_ready    (d2h_mshr_req_ready),
      .mshr_arb_fill_req     (mshr_arb_fill_req),
      .mshr_arb_fill_group   (mshr_arb_fill_group),
      .arb_mshr_fill_grant   (arb_mshr_fill_grant),
      .mshr_data_fill_f2     (mshr_data_fill_f2),
      .mshr_data_fill_line_f2(mshr_data_fill_line_f2),
      .mshr_tag_fill_f2      (mshr_tag_fill_f2),
      .mshr_port_wake        (mshr_port_wake),
      .mshr_port_cpl         (mshr_port_cpl),
      .mshr_port_cpl_line    (mshr_port_cpl_line),
      .port_mshr_cpl_credit  (port_mshr_cpl_credit),
      .mshr_rel_trk          (mshr_rel_trk),
      .mshr_arb_credit       (mshr_arb_credit),
      .evict_mshr_pull_done  (evict_mshr_pull_done),
      .mshr_evict_pull_cancel(mshr_evict_pull_cancel),
      .mshr_csr_trk_live     (mshr_csr_trk_live),
      .mshr_csr_flush_done   (mshr_csr_flush_done)
  );

  // ===========================================================================
  // D2H requests
  // ===========================================================================
  dh_d2hreq u_d2hreq (
      .clk                  (clk),
      .rst_n                (rst_n_d2hreq),
      .mshr_d2h_req_valid   (mshr_d2h_req_valid),
      .mshr_d2h_req         (mshr_d2h_req),
      .d2h_mshr_req_ready   (d2h_mshr_req_ready),
      .evict_d2h_req_valid  (evict_d2h_req_valid),
      .evict_d2h_req        (evict_d2h_req),
      .d2h_evict_req_ready  (d2h_evict_req_ready),
      .d2h_req_valid        (d2h_req_valid),
      .d2h_req              (d2h_req),
      .d2h_req_credit_return(d2h_req_credit_return)
  );

  // ===========================================================================
  // H2D responses and data
  // ===========================================================================
  dh_h2drx #(
      .NumTrackers(NumTrackers)
  ) u_h2drx (
      .clk                   (clk),
      .rst_n                 (rst_n_h2drx),
      .h2d_rsp_valid         (h2d_rsp_valid),
      .h2d_rsp               (h2d_rsp),
      .h2d_data_valid        (h2d_data_valid),
      .h2d_data              (h2d_data),
      .h2d_rsp_credit_return (h2d_rsp_credit_return),
      .h2d_data_credit_return(h2d_data_credit_return),
      .mshr_h2drx_status     (mshr_h2drx_status),
      .evict_h2drx_status    (evict_h2drx_status),
      .h2drx_mshr_go         (h2drx_mshr_go),
      .h2drx_mshr_data       (h2drx_mshr_data),
      .h2drx_mshr_data_line  (h2drx_mshr_data_line),
      .h2drx_evict_rsp       (h2drx_evict_rsp),
      .h2drx_csr_proto       (h2drx_csr_proto)
  );

  // ===========================================================================
  // Snoops
  // ===========================================================================
  logic       evict_snp_data_done;
  snoop_idx_t evict_snp_data_idx;

  dh_snp u_snp (
      .clk                  (clk),
      .rst_n                (rst_n_snp),
      .h2d_req_valid        (h2d_req_valid),
      .h2d_req              (h2d_req),
      .h2d_req_credit_return(h2d_req_credit_return),
      .snp_arb_op           (snp_arb_op),
      .arb_snp_ready        (arb_snp_ready),
      .tag_outcome_t3       (tag_outcome_t3),
      .mshr_rel_trk         (mshr_rel_trk),
      .evict_snp_data_done  (evict_snp_data_done),
      .evict_snp_data_idx   (evict_snp_data_idx),
      .d2h_rsp_valid        (d2h_rsp_valid),
      .d2h_rsp              (d2h_rsp),
      .d2h_rsp_credit_return(d2h_rsp_credit_return)
  );

  // ===========================================================================
  // Evictions and write pulls
  // ===========================================================================
  dh_evict #(
      .NumPartitions(NumPartitions)
  ) u_evict (
      .clk                   (clk),
      .rst_n                 (rst_n_evict),
      .evict_tag_lookup_t2   (evict_tag_lookup_t2),
      .evict_tag_offer       (evict_tag_offer),
      .evict_tag_pull_offer  (evict_tag_pull_offer),
      .arb_tag_op_i          (arb_tag_op_i),
      .tag_evict_alloc_t3    (tag_evict_alloc_t3),
      .tag_evict_snoop_t3    (tag_evict_snoop_t3),
      .tag_mshr_alloc_t3     (tag_mshr_alloc_t3),
      .tag_outcome_t3        (tag_outcome_t3),
      .data_evict_line_d4    (data_evict_line_d4),
      .data_evict_data_d4    (data_evict_data_d4),
      .data_evict_strb_d4    (data_evict_strb_d4),
      .evict_d2h_req_valid   (evict_d2h_req_valid),
      .evict_d2h_req         (evict_d2h_req),
      .d2h_evict_req_ready   (d2h_evict_req_ready),
      .h2drx_evict_rsp       (h2drx_evict_rsp),
      .evict_h2drx_status    (evict_h2drx_status),
      .evict_mshr_pull_done  (evict_mshr_pull_done),
      .mshr_evict_pull_cancel(mshr_evict_pull_cancel),
      .d2h_data_valid        (d2h_data_valid),
      .d2h_data              (d2h_data),
      .d2h_data_credit_return(d2h_data_credit_return),
      .evict_snp_data_done   (evict_snp_data_done),
      .evict_snp_data_idx    (evict_snp_data_idx),
      .evict_rel             (evict_rel),
      .evict_csr_empty       (evict_csr_empty),
      .evict_csr_drop        (evict_csr_drop),
      .csr_evict_part_cfg    (csr_part_cfg)
  );

  // ===========================================================================
  // Registers and flush sequencer
  // ===========================================================================
  dh_csr #(
      .NumPorts     (NumPorts),
      .NumPartitions(NumPartitions),
      .NumTrackers  (NumTrackers),
      .CapacityKib  (CapacityKib)
  ) u_csr (
      .clk                (clk),
      .rst_n              (rst_n_csr),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_pready         (apb_pready),
      .apb_prdata         (apb_prdata),
      .apb_pslverr        (apb_pslverr),
      .irq                (irq),
      .csr_arb_port_part  (csr_arb_port_part),
      .csr_arb_port_weight(csr_arb_port_weight),
      .csr_part_cfg       (csr_part_cfg),
      .csr_arb_flush_op   (csr_arb_flush_op),
      .arb_csr_flush_ready(arb_csr_flush_ready),
      .tag_outcome_t3     (tag_outcome_t3),
      .csr_tag_flush_hold (csr_tag_flush_hold),
      .csr_tag_flush_addr (csr_tag_flush_addr),
      .tag_csr_perf_t3    (tag_csr_perf_t3),
      .arb_csr_trk_full   (arb_csr_trk_full),
      .data_csr_ecc_d4    (data_csr_ecc_d4),
      .h2drx_csr_proto    (h2drx_csr_proto),
      .evict_csr_drop     (evict_csr_drop),
      .evict_csr_empty    (evict_csr_empty),
      .evict_csr_status   (evict_h2drx_status),
      .mshr_csr_trk_live  (mshr_csr_trk_live),
      .mshr_csr_flush_done(mshr_csr_flush_done),
      .csr_port_flush_done(csr_port_flush_done)
  );

endmodule
