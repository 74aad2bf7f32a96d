// -----------------------------------------------------------------------------
// dh_arb_pkg.sv : arbiter deficit, entry and request types
// -----------------------------------------------------------------------------
package dh_arb_pkg;
  import dh_pkg::*;

  // ===========================================================================
  // Deficit counters
  // ===========================================================================
  localparam int unsigned DeficitWidth = 10;

  typedef logic signed [DeficitWidth-1:0] deficit_t;

  localparam deficit_t DeficitFloor = deficit_t'(-256);

  function automatic deficit_t deficit_weight(logic [7:0] weight);
    return (weight == 8'd0) ? deficit_t'(1) : deficit_t'({2'b00, weight});
  endfunction

  // ===========================================================================
  // Credit deficit counters
  // ===========================================================================
  // A refund comes back RefundDelay cycles after its take and is never
  // clipped, so a reload to twice the weight can be followed by the refunds
  // of the takes still in the bank pipeline.
  localparam int unsigned RefundDelay = 5;
  localparam int unsigned CreditDeficitWidth = DeficitWidth + 1;

  typedef logic signed [CreditDeficitWidth-1:0] credit_deficit_t;

  localparam credit_deficit_t CreditDeficitFloor = credit_deficit_t'(-256);
  localparam credit_deficit_t CreditDeficitCeiling = credit_deficit_t'(2 * 255 + RefundDelay);

  // ===========================================================================
  // Request stage entry
  // ===========================================================================
  typedef struct packed {
    port_req_t  req;
    line_data_t wdata;
    line_strb_t wstrb;
  } port_entry_t;

  // ===========================================================================
  // Request class
  // ===========================================================================
  function automatic logic needs_credit(op_kind_e kind, logic replay);
    return !replay && ((kind == OpRead) || (kind == OpWrite) || (kind == OpAtomic));
  endfunction

endpackage
