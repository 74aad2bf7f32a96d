// -----------------------------------------------------------------------------
// dh_data.sv : data arrays of the four banks
// -----------------------------------------------------------------------------
module dh_data
  import dh_pkg::*;
#(
    parameter int unsigned CapacityKib = DefaultCapacityKib
) (
    input  logic        clk,
    input  logic        rst_n,
    input  line_data_t  arb_data_wdata_i      [NumBanks],
    input  line_strb_t  arb_data_wstrb_i      [NumBanks],
    input  data_op_t    tag_data_op_t2        [NumBanks],
    input  fill_write_t mshr_data_fill_f2     [NumBanks],
    input  line_data_t  mshr_data_fill_line_f2[NumBanks],
    output port_cpl_t   data_port_cpl_d4      [NumBanks],
    output line_data_t  data_port_line_d4     [NumBanks],
    output evict_line_t data_evict_line_d4    [NumBanks],
    output line_data_t  data_evict_data_d4    [NumBanks],
    output line_strb_t  data_evict_strb_d4    [NumBanks],
    output ecc_event_t  data_csr_ecc_d4       [NumBanks]
);

  localparam int unsigned SetsPerBank = sets_per_bank(CapacityKib);

  if ((CapacityKib < MinCapacityKib) || (CapacityKib > MaxCapacityKib) ||
      (SetsPerBank & (SetsPerBank - 1)) != 0) begin : gen_bad_capacity
    $error("dh_data: CapacityKib must be a power of two from 32 to 256");
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    dh_data_bank #(
        .SetsPerBank(SetsPerBank)
    ) u_bank (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .arb_data_wdata_i      (arb_data_wdata_i[bank]),
        .arb_data_wstrb_i      (arb_data_wstrb_i[bank]),
        .tag_data_op_t2        (tag_data_op_t2[bank]),
        .mshr_data_fill_f2     (mshr_data_fill_f2[bank]),
        .mshr_data_fill_line_f2(mshr_data_fill_line_f2[bank]),
        .data_port_cpl_d4      (data_port_cpl_d4[bank]),
        .data_port_line_d4     (data_port_line_d4[bank]),
        .data_evict_line_d4    (data_evict_line_d4[bank]),
        .data_evict_data_d4    (data_evict_data_d4[bank]),
        .data_evict_strb_d4    (data_evict_strb_d4[bank]),
        .data_csr_ecc_d4       (data_csr_ecc_d4[bank])
    );
  end

endmodule
