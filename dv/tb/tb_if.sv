// -----------------------------------------------------------------------------
// tb_if.sv : testbench interfaces for engine, host and APB pins
// -----------------------------------------------------------------------------
// The three pin interfaces share one file. Their signals are driven and read
// by testbench classes through virtual interfaces, which lint does not follow.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface tb_eng_if (
    input logic clk
);
  import dh_pkg::*;

  logic    awvalid;
  logic    awready;
  axi_aw_t aw;
  logic    wvalid;
  logic    wready;
  axi_w_t  w;
  logic    bvalid;
  logic    bready;
  axi_b_t  b;
  logic    arvalid;
  logic    arready;
  axi_ar_t ar;
  logic    rvalid;
  logic    rready;
  axi_r_t  r;
endinterface

interface tb_host_if (
    input logic clk
);
  import dh_pkg::*;

  logic      rst_n;

  // host channels
  logic      d2h_req_valid;
  d2h_req_t  d2h_req;
  logic      d2h_req_credit_return;
  logic      d2h_rsp_valid;
  d2h_rsp_t  d2h_rsp;
  logic      d2h_rsp_credit_return;
  logic      d2h_data_valid;
  d2h_data_t d2h_data;
  logic      d2h_data_credit_return;
  logic      h2d_req_valid;
  h2d_req_t  h2d_req;
  logic      h2d_req_credit_return;
  logic      h2d_rsp_valid;
  h2d_rsp_t  h2d_rsp;
  logic      h2d_rsp_credit_return;
  logic      h2d_data_valid;
  h2d_data_t h2d_data;
  logic      h2d_data_credit_return;

  // host model invariants, published for the bound checker
  logic      model_snoop_before_go;
  logic      model_writer_conflict;
endinterface

interface tb_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;
endinterface
