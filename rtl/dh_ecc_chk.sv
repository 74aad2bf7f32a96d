// -----------------------------------------------------------------------------
// dh_ecc_chk.sv : assertions for the SECDED decoder
// -----------------------------------------------------------------------------
module dh_ecc_chk
  import dh_data_ecc_pkg::*;
(
    input ecc_data_t  data,
    input ecc_check_t syndrome,
    input ecc_data_t  corrected,
    input logic       ce,
    input logic       ue
);

  // ===========================================================================
  // Syndrome classes
  // ===========================================================================
  // One flipped bit of the 72 gives its own column as the syndrome, a data
  // column or a single check bit. Two flipped bits give a nonzero syndrome of
  // even weight, because every column has odd weight.
  ecc_data_t  flipped;
  ecc_check_t flipped_check;
  logic       data_column;
  logic       check_column;
  logic       even_weight;

  assign flipped = corrected ^ data;

  always_comb begin
    data_column = 1'b0;
    for (int unsigned column = 0; column < EccDataWidth; column++) begin
      data_column = data_column || (syndrome == HsiaoColumns[column]);
    end
    for (int unsigned row = 0; row < EccCheckWidth; row++) begin
      flipped_check[row] = ^(flipped & HsiaoRows[row]);
    end
  end

  assign check_column = $onehot(syndrome);
  assign even_weight  = (syndrome != '0) && !(^syndrome);

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The decoder has no clock, so these are checked whenever an input changes
  always_comb begin
    if (!$isunknown(syndrome) && !$isunknown(data)) begin
      a_clean_word :
      assert (syndrome != '0 || (!ce && !ue && corrected == data))
      else $error("dh_ecc_dec: clean word changed or flagged");

      a_single_corrected :
      assert (!(data_column || check_column) || (ce && !ue && $countones(
          flipped
      ) <= 1 && flipped_check == (check_column ? '0 : syndrome)))
      else $error("dh_ecc_dec: single error with syndrome %h not corrected", syndrome);

      a_double_flagged :
      assert (!even_weight || (ue && !ce && corrected == data))
      else $error("dh_ecc_dec: double error with syndrome %h not flagged", syndrome);
    end
  end

endmodule

bind dh_ecc_dec dh_ecc_chk u_ecc_chk (
    .data     (data),
    .syndrome (syndrome),
    .corrected(corrected),
    .ce       (ce),
    .ue       (ue)
);
