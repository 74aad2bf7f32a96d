// -----------------------------------------------------------------------------
// dh_ecc_enc.sv : SECDED (72,64) check-bit encoder
// -----------------------------------------------------------------------------
module dh_ecc_enc
  import dh_data_ecc_pkg::*;
(
    input  ecc_data_t  data,
    output ecc_check_t check
);

  always_comb begin
    for (int unsigned row = 0; row < EccCheckWidth; row++) begin
      check[row] = ^(data & HsiaoRows[row]);
    end
  end

endmodule
