// -----------------------------------------------------------------------------
// dh_rst_stage.sv : reset retiming flop of one unit
// -----------------------------------------------------------------------------
module dh_rst_stage (
    input  logic clk,
    input  logic rst_n_sync,
    output logic rst_n_unit
);

  // The bound checkers of the unit also sample its reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic stage_q;
  /* verilator lint_on SYNCASYNCNET */

  // Every unit has a flop of its own, so synthesis must not merge them
  (* keep *)
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= 1'b1;
    end
  end

  assign rst_n_unit = stage_q;

endmodule
