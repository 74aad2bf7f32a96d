rtl/dh_pkg.sv
rtl/dh_ram_1r1w.sv
rtl/dh_fifo.sv
rtl/dh_fifo_chk.sv
rtl/dh_evict_offer.sv
rtl/dh_evict_cam.sv
rtl/dh_evict_pick.sv
rtl/dh_evict_store.sv
rtl/dh_evict_table.sv
rtl/dh_evict_pull.sv
rtl/dh_evict_dout.sv
rtl/dh_evict.sv
rtl/dh_evict_chk.sv
dv/unit/evict/lint.vlt
dv/unit/evict/tb_evict.sv
