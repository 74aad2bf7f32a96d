// -----------------------------------------------------------------------------
// m96_credit.sv : tracker credit returns with their counters
// -----------------------------------------------------------------------------
module m96_credit
  import dh_pkg::*;
  import dh_mshr_pkg::*;
  import dh_arb_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  trk_free_t                         table_replay_free   [         NumBanks],
    input  trk_free_t                         fill_free_f2,
    input  credit_return_t                    fill_credit_s0,
    input  logic           [DefaultPorts-1:0] port_wait,
    input  part_idx_t                         port_part           [     DefaultPorts],
    input  logic                        [7:0] csr_arb_port_weight [     DefaultPorts],
    input  logic           [DefaultPorts-1:0] port_take,
    output logic           [DefaultPorts-1:0] port_permit,
    input  pipe_op_t                          arb_tag_op_i        [         NumBanks],
    input  outcome_t                          tag_outcome_t3      [         NumBanks],
    input  part_cfg_t                         csr_arb_part_cfg    [DefaultPartitions],
    output logic                              arb_csr_trk_full    [DefaultPartitions]
);

  credit_return_t credit[NumBanks+1];

  dh_mshr_release u_release (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_replay_free(table_replay_free),
      .fill_free_f2     (fill_free_f2),
      .fill_credit_s0   (fill_credit_s0),
      .mshr_rel_trk     (),
      .mshr_arb_credit  (credit),
      .release_count    ()
  );

  dh_arb_credit u_credit (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_wait          (port_wait),
      .port_part          (port_part),
      .csr_arb_port_weight(csr_arb_port_weight),
      .port_take          (port_take),
      .port_permit        (port_permit),
      .arb_tag_op_i       (arb_tag_op_i),
      .tag_outcome_t3     (tag_outcome_t3),
      .mshr_arb_credit    (credit),
      .csr_arb_part_cfg   (csr_arb_part_cfg),
      .arb_csr_trk_full   (arb_csr_trk_full)
  );

endmodule
