rtl/dh_arb_chk.sv
rtl/dh_arb_bank_chk.sv
rtl/dh_arb_req_chk.sv
rtl/dh_csr_chk.sv
rtl/dh_d2hreq_chk.sv
rtl/dh_data_chk.sv
rtl/dh_ecc_chk.sv
rtl/dh_evict_chk.sv
rtl/dh_fifo_chk.sv
rtl/dh_h2drx_chk.sv
rtl/dh_mshr_chk.sv
rtl/dh_mshr_freelist_chk.sv
rtl/dh_mshr_queue_chk.sv
rtl/dh_port_chk.sv
rtl/dh_snp_chk.sv
rtl/dh_tag_chk.sv
