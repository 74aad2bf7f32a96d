// -----------------------------------------------------------------------------
// dh_ecc_formal.sv : SECDED codec proof wrapper
// -----------------------------------------------------------------------------
module dh_ecc_formal
  import dh_data_ecc_pkg::*;
(
    input ecc_data_t       data,
    input logic      [6:0] first_bit,
    input logic      [6:0] second_bit,
    input logic            first_flip,
    input logic            second_flip
);

  localparam int unsigned CodeWidth = EccDataWidth + EccCheckWidth;

  typedef logic [CodeWidth-1:0] code_t;

  // ===========================================================================
  // Error positions
  // ===========================================================================
  code_t flip;

  always_comb begin
    assume (int'(first_bit) < CodeWidth);
    assume (int'(second_bit) < CodeWidth);
    assume (!second_flip || (first_flip && (second_bit != first_bit)));
  end

  assign flip = (code_t'(first_flip) << first_bit) | (code_t'(second_flip) << second_bit);

  // ===========================================================================
  // Write, store and read
  // ===========================================================================
  ecc_check_t check;
  ecc_data_t  stored_data;
  ecc_check_t stored_check;
  ecc_check_t recomputed;
  ecc_check_t syndrome;
  ecc_data_t  corrected;
  logic       ce;
  logic       ue;

  dh_ecc_enc u_enc (
      .data (data),
      .check(check)
  );

  assign {stored_check, stored_data} = {check, data} ^ flip;

  dh_ecc_enc u_syndrome_enc (
      .data (stored_data),
      .check(recomputed)
  );

  assign syndrome = recomputed ^ stored_check;

  dh_ecc_dec u_dec (
      .data     (stored_data),
      .syndrome (syndrome),
      .corrected(corrected),
      .ce       (ce),
      .ue       (ue)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!first_flip) begin
      a_clean_word : assert (!ce && !ue && (corrected == data));
    end
    if (first_flip && !second_flip) begin
      a_single_corrected : assert (ce && !ue && (corrected == data));
    end
    if (second_flip) begin
      a_double_flagged : assert (ue && !ce);
    end
  end

endmodule
