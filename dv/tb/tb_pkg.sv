// -----------------------------------------------------------------------------
// tb_pkg.sv : top-level testbench classes and reference model
// -----------------------------------------------------------------------------
// Several small classes share a file, and constructors take arguments named
// after the members they set. Some members are kept for tests and reports
// only or set by tests, and helpers take whole addresses of which they use a
// part.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off UNUSEDSIGNAL */
package dh_tb_pkg;
  import dh_pkg::*;

  `include "tb_util.svh"
  `include "tb_model.svh"
  `include "tb_cover.svh"
  `include "tb_axi.svh"
  `include "tb_host.svh"
  `include "tb_apb.svh"
  `include "tb_env.svh"

endpackage
/* verilator lint_on VARHIDDEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
