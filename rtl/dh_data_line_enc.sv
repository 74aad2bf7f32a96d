// -----------------------------------------------------------------------------
// dh_data_line_enc.sv : check bits for one data line
// -----------------------------------------------------------------------------
module dh_data_line_enc
  import dh_pkg::*;
  import dh_data_ecc_pkg::*;
(
    input  line_data_t                data,
    output logic       [EccWidth-1:0] check
);

  localparam int unsigned NumWords = LineWidth / EccDataWidth;

  for (genvar word = 0; word < NumWords; word++) begin : gen_word
    dh_ecc_enc u_enc (
        .data (data[word*EccDataWidth+:EccDataWidth]),
        .check(check[word*EccCheckWidth+:EccCheckWidth])
    );
  end

endmodule
