// -----------------------------------------------------------------------------
// tb_arb_harness.sv : arbiter under test on the bench pins
// -----------------------------------------------------------------------------
module tb_arb_harness #(
    parameter int NumPorts      = dh_pkg::DefaultPorts,
    parameter int NumPartitions = dh_pkg::DefaultPartitions,
    parameter int NumTrackers   = dh_pkg::DefaultTrackers
) (
    tb_arb_if bus
);

  dh_arb #(
      .NumPorts     (NumPorts),
      .NumPartitions(NumPartitions),
      .NumTrackers  (NumTrackers)
  ) u_arb (
      .clk                (bus.clk),
      .rst_n              (bus.rst_n),
      .port_arb_req_valid (bus.port_arb_req_valid),
      .port_arb_req       (bus.port_arb_req),
      .port_arb_req_wdata (bus.port_arb_req_wdata),
      .port_arb_req_wstrb (bus.port_arb_req_wstrb),
      .arb_port_req_ready (bus.arb_port_req_ready),
      .snp_arb_op         (bus.snp_arb_op),
      .arb_snp_ready      (bus.arb_snp_ready),
      .csr_arb_flush_op   (bus.csr_arb_flush_op),
      .arb_csr_flush_ready(bus.arb_csr_flush_ready),
      .mshr_arb_fill_req  (bus.mshr_arb_fill_req),
      .mshr_arb_fill_group(bus.mshr_arb_fill_group),
      .arb_mshr_fill_grant(bus.arb_mshr_fill_grant),
      .arb_tag_op_i       (bus.arb_tag_op_i),
      .arb_data_wdata_i   (bus.arb_data_wdata_i),
      .arb_data_wstrb_i   (bus.arb_data_wstrb_i),
      .tag_outcome_t3     (bus.tag_outcome_t3),
      .mshr_arb_credit    (bus.mshr_arb_credit),
      .csr_arb_port_part  (bus.csr_arb_port_part),
      .csr_arb_port_weight(bus.csr_arb_port_weight),
      .csr_arb_part_cfg   (bus.part_cfg),
      .arb_csr_trk_full   (bus.arb_csr_trk_full)
  );

endmodule
