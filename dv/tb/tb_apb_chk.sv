// -----------------------------------------------------------------------------
// tb_apb_chk.sv : APB4 handshake checks, bound to dh_top
// -----------------------------------------------------------------------------
// The checks sample the asynchronous reset at the clock, as the rules they
// check are stated per cycle.
/* verilator lint_off SYNCASYNCNET */
module tb_apb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic        apb_pready,
    input logic [31:0] apb_prdata,
    input logic        apb_pslverr
);

  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("APB setup phase not followed by access");

  a_access_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready |=>
      apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ))
  else $error("APB access changed before PREADY");

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && apb_pready && !apb_pwrite |-> !$isunknown(
      {apb_prdata, apb_pslverr}
  ))
  else $error("APB read data unknown");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("PREADY in reset");

endmodule
