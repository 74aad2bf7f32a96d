// -----------------------------------------------------------------------------
// tb_bind.sv : protocol checkers bound into dh_top
// -----------------------------------------------------------------------------
bind dh_top tb_axi_chk #(
    .NumPorts(NumPorts)
) u_tb_axi_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .eng_awvalid(eng_awvalid),
    .eng_awready(eng_awready),
    .eng_aw     (eng_aw),
    .eng_wvalid (eng_wvalid),
    .eng_wready (eng_wready),
    .eng_w      (eng_w),
    .eng_bvalid (eng_bvalid),
    .eng_bready (eng_bready),
    .eng_b      (eng_b),
    .eng_arvalid(eng_arvalid),
    .eng_arready(eng_arready),
    .eng_ar     (eng_ar),
    .eng_rvalid (eng_rvalid),
    .eng_rready (eng_rready),
    .eng_r      (eng_r)
);

bind dh_top tb_host_chk u_tb_host_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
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
    .h2d_req_credit_return (h2d_req_credit_return),
    .h2d_rsp_valid         (h2d_rsp_valid),
    .h2d_rsp_credit_return (h2d_rsp_credit_return),
    .h2d_data_valid        (h2d_data_valid),
    .h2d_data_credit_return(h2d_data_credit_return)
);

bind dh_top tb_apb_chk u_tb_apb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pready (apb_pready),
    .apb_prdata (apb_prdata),
    .apb_pslverr(apb_pslverr)
);
