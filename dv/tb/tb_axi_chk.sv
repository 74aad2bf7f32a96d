// -----------------------------------------------------------------------------
// tb_axi_chk.sv : engine port handshake checks, bound to dh_top
// -----------------------------------------------------------------------------
// The checks sample the asynchronous reset at the clock, as the rules they
// check are stated per cycle.
/* verilator lint_off SYNCASYNCNET */
module tb_axi_chk
  import dh_pkg::*;
#(
    parameter int unsigned NumPorts = DefaultPorts
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic    [NumPorts-1:0] eng_awvalid,
    input logic    [NumPorts-1:0] eng_awready,
    input axi_aw_t [NumPorts-1:0] eng_aw,
    input logic    [NumPorts-1:0] eng_wvalid,
    input logic    [NumPorts-1:0] eng_wready,
    input axi_w_t  [NumPorts-1:0] eng_w,
    input logic    [NumPorts-1:0] eng_bvalid,
    input logic    [NumPorts-1:0] eng_bready,
    input axi_b_t  [NumPorts-1:0] eng_b,
    input logic    [NumPorts-1:0] eng_arvalid,
    input logic    [NumPorts-1:0] eng_arready,
    input axi_ar_t [NumPorts-1:0] eng_ar,
    input logic    [NumPorts-1:0] eng_rvalid,
    input logic    [NumPorts-1:0] eng_rready,
    input axi_r_t  [NumPorts-1:0] eng_r
);

  for (genvar p = 0; p < NumPorts; p++) begin : g_port

    // ===========================================================================
    // Requester side, held until accepted
    // ===========================================================================
    a_aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      eng_awvalid[p] && !eng_awready[p] |=> eng_awvalid[p] && $stable(
        eng_aw[p]
    ))
    else $error("port %0d: AW dropped or changed before AWREADY", p);

    a_w_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      eng_wvalid[p] && !eng_wready[p] |=> eng_wvalid[p] && $stable(
        eng_w[p]
    ))
    else $error("port %0d: W dropped or changed before WREADY", p);

    a_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      eng_arvalid[p] && !eng_arready[p] |=> eng_arvalid[p] && $stable(
        eng_ar[p]
    ))
    else $error("port %0d: AR dropped or changed before ARREADY", p);

    // ===========================================================================
    // Responder side
    // ===========================================================================
    a_b_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      eng_bvalid[p] && !eng_bready[p] |=> eng_bvalid[p] && $stable(
        eng_b[p]
    ))
    else $error("port %0d: B dropped or changed before BREADY", p);

    a_r_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      eng_rvalid[p] && !eng_rready[p] |=> eng_rvalid[p] && $stable(
        eng_r[p]
    ))
    else $error("port %0d: R dropped or changed before RREADY", p);

    a_b_known :
    assert property (@(posedge clk) disable iff (!rst_n) eng_bvalid[p] |-> !$isunknown(eng_b[p]))
    else $error("port %0d: B with unknown bits", p);

    a_r_known :
    assert property (@(posedge clk) disable iff (!rst_n) eng_rvalid[p] |-> !$isunknown(eng_r[p]))
    else $error("port %0d: R with unknown bits", p);

    // ===========================================================================
    // Reset
    // ===========================================================================
    a_reset_quiet :
    assert property (@(posedge clk)
      !rst_n |-> !eng_awready[p] && !eng_wready[p] && !eng_arready[p] && !eng_bvalid[p] &&
                 !eng_rvalid[p])
    else $error("port %0d: handshake offered in reset", p);
  end

endmodule
