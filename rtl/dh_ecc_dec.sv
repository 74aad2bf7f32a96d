// -----------------------------------------------------------------------------
// dh_ecc_dec.sv : SECDED (72,64) correction from a syndrome
// -----------------------------------------------------------------------------
module dh_ecc_dec
  import dh_data_ecc_pkg::*;
(
    input  ecc_data_t  data,
    input  ecc_check_t syndrome,
    output ecc_data_t  corrected,
    output logic       ce,
    output logic       ue
);

  ecc_data_t flip;
  logic      check_bit_error;

  // Single-bit match
  always_comb begin
    for (int unsigned column = 0; column < EccDataWidth; column++) begin
      flip[column] = (syndrome == HsiaoColumns[column]);
    end
  end

  assign check_bit_error = (|syndrome) && !(|(syndrome & (syndrome - 1'b1)));

  // Correct and classify
  assign corrected       = data ^ flip;
  assign ce              = (|flip) || check_bit_error;
  assign ue              = (|syndrome) && !ce;

endmodule
