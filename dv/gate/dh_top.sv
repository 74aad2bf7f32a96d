// -----------------------------------------------------------------------------
// dh_top.sv : parameter shell around the synthesized netlist
// -----------------------------------------------------------------------------
module dh_top
  import dh_pkg::*;
#(
    parameter int unsigned NumPorts      = DefaultPorts,
    parameter int unsigned NumTrackers   = DefaultTrackers,
    parameter int unsigned CapacityKib   = DefaultCapacityKib,
    parameter int unsigned NumPartitions = DefaultPartitions
) (
    input  logic                    clk,
    input  logic                    rst_n,

    // engine ports
    input  logic     [NumPorts-1:0] eng_awvalid,
    output logic     [NumPorts-1:0] eng_awready,
    input  axi_aw_t  [NumPorts-1:0] eng_aw,
    input  logic     [NumPorts-1:0] eng_wvalid,
    output logic     [NumPorts-1:0] eng_wready,
    input  axi_w_t   [NumPorts-1:0] eng_w,
    output logic     [NumPorts-1:0] eng_bvalid,
    input  logic     [NumPorts-1:0] eng_bready,
    output axi_b_t   [NumPorts-1:0] eng_b,
    input  logic     [NumPorts-1:0] eng_arvalid,
    output logic     [NumPorts-1:0] eng_arready,
    input  axi_ar_t  [NumPorts-1:0] eng_ar,
    output logic     [NumPorts-1:0] eng_rvalid,
    input  logic     [NumPorts-1:0] eng_rready,
    output axi_r_t   [NumPorts-1:0] eng_r,

    // host channels
    output logic                    d2h_req_valid,
    output d2h_req_t                d2h_req,
    input  logic                    d2h_req_credit_return,
    output logic                    d2h_rsp_valid,
    output d2h_rsp_t                d2h_rsp,
    input  logic                    d2h_rsp_credit_return,
    output logic                    d2h_data_valid,
    output d2h_data_t               d2h_data,
    input  logic                    d2h_data_credit_return,
    input  logic                    h2d_req_valid,
    input  h2d_req_t                h2d_req,
    output logic                    h2d_req_credit_return,
    input  logic                    h2d_rsp_valid,
    input  h2d_rsp_t                h2d_rsp,
    output logic                    h2d_rsp_credit_return,
    input  logic                    h2d_data_valid,
    input  h2d_data_t               h2d_data,
    output logic                    h2d_data_credit_return,

    // APB4
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic             [11:0] apb_paddr,
    input  logic             [31:0] apb_pwdata,
    input  logic              [3:0] apb_pstrb,
    input  logic              [2:0] apb_pprot,
    output logic                    apb_pready,
    output logic             [31:0] apb_prdata,
    output logic                    apb_pslverr,
    output logic                    irq
);

  // The netlist was synthesized for one set of parameters, which must be the
  // ones given here. The testbench reads CONFIG to confirm them.
  dh_top_netlist u_netlist (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .eng_awvalid           (eng_awvalid),
      .eng_awready           (eng_awready),
      .eng_aw                (eng_aw),
      .eng_wvalid            (eng_wvalid),
      .eng_wready            (eng_wready),
      .eng_w                 (eng_w),
      .eng_bvalid            (eng_bvalid),
      .eng_bready            (eng_bready),
      .eng_b                 (eng_b),
      .eng_arvalid           (eng_arvalid),
      .eng_arready           (eng_arready),
      .eng_ar                (eng_ar),
      .eng_rvalid            (eng_rvalid),
      .eng_rready            (eng_rready),
      .eng_r                 (eng_r),
      .d2h_req_valid         (d2h_req_valid),
      .d2h_req               (d2h_req),
      .d2h_req_credit_return (d2h_req_credit_return),
      .d2h_rsp_valid         (d2h_rsp_valid),
      .d2h_rsp               (d2h_rsp),
      .d2h_rsp_credit_return (d2h_rsp_credit_return),
      .d2h_data_valid        (d2h_data_valid),
      .d2h_data              (d2h_data),
      .d2h_data_credit_return(d2h_data_credit_return),
      .h2d_req_valid         (h2d_req_valid),
      .h2d_req               (h2d_req),
      .h2d_req_credit_return (h2d_req_credit_return),
      .h2d_rsp_valid         (h2d_rsp_valid),
      .h2d_rsp               (h2d_rsp),
      .h2d_rsp_credit_return (h2d_rsp_credit_return),
      .h2d_data_valid        (h2d_data_valid),
      .h2d_data              (h2d_data),
      .h2d_data_credit_return(h2d_data_credit_return),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_pready            (apb_pready),
      .apb_prdata            (apb_prdata),
      .apb_pslverr           (apb_pslverr),
      .irq                   (irq)
  );

endmodule
