// -----------------------------------------------------------------------------
// tb_model_chk.sv : host model ordering and ownership checks
// -----------------------------------------------------------------------------
// The checks sample the asynchronous reset at the clock, as the rules they
// check are stated per cycle.
/* verilator lint_off SYNCASYNCNET */
module tb_model_chk (
    input logic clk,
    input logic rst_n,
    input logic model_snoop_before_go,
    input logic model_writer_conflict
);

  // A snoop may go out with the GO of its line, never ahead of it
  a_go_before_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) !model_snoop_before_go)
  else $error("host snooped a line ahead of the GO it decided for it");

  a_single_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !model_writer_conflict)
  else $error("snoop filter shows a writer beside another holder");

endmodule
