rtl/dh_pkg.sv
rtl/dh_data_ecc_pkg.sv
rtl/dh_mshr_pkg.sv
rtl/dh_port_pkg.sv
rtl/dh_arb_pkg.sv
rtl/dh_amo.sv
rtl/dh_arb.sv
rtl/dh_arb_bank.sv
rtl/dh_arb_credit.sv
rtl/dh_arb_req.sv
rtl/dh_arb_rotate.sv
rtl/dh_arb_wrr.sv
rtl/dh_csr.sv
rtl/dh_csr_counters.sv
rtl/dh_csr_flush.sv
rtl/dh_d2hreq.sv
rtl/dh_data.sv
rtl/dh_data_bank.sv
rtl/dh_data_line_enc.sv
rtl/dh_ecc_dec.sv
rtl/dh_ecc_enc.sv
rtl/dh_evict.sv
rtl/dh_evict_cam.sv
rtl/dh_evict_pick.sv
rtl/dh_evict_store.sv
rtl/dh_evict_dout.sv
rtl/dh_evict_offer.sv
rtl/dh_evict_pull.sv
rtl/dh_evict_table.sv
rtl/dh_fifo.sv
rtl/dh_h2drx.sv
rtl/dh_mshr.sv
rtl/dh_mshr_cam.sv
rtl/dh_mshr_fill.sv
rtl/dh_mshr_freelist.sv
rtl/dh_mshr_queue.sv
rtl/dh_mshr_release.sv
rtl/dh_mshr_table.sv
rtl/dh_port.sv
rtl/dh_port_rd.sv
rtl/dh_port_rsp.sv
rtl/dh_port_link.sv
rtl/dh_port_slot.sv
rtl/dh_port_pick.sv
rtl/dh_port_table.sv
rtl/dh_port_wr.sv
rtl/dh_ram_1r1w.sv
rtl/dh_ram_sp.sv
rtl/dh_rst_stage.sv
rtl/dh_rst_sync.sv
rtl/dh_snp.sv
rtl/dh_tag.sv
rtl/dh_tag_bank.sv
rtl/dh_tag_decide.sv
rtl/dh_tag_plru.sv
rtl/dh_top.sv
