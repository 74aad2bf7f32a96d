rtl/dh_pkg.sv
rtl/dh_mshr_pkg.sv
rtl/dh_ram_1r1w.sv
rtl/dh_fifo.sv
rtl/dh_mshr_queue.sv
rtl/dh_mshr_freelist.sv
rtl/dh_mshr_cam.sv
rtl/dh_mshr_table.sv
rtl/dh_mshr_fill.sv
rtl/dh_mshr_release.sv
rtl/dh_mshr.sv
rtl/dh_h2drx.sv
rtl/dh_d2hreq.sv
rtl/dh_fifo_chk.sv
rtl/dh_mshr_queue_chk.sv
rtl/dh_mshr_chk.sv
rtl/dh_mshr_freelist_chk.sv
rtl/dh_h2drx_chk.sv
rtl/dh_d2hreq_chk.sv
dv/unit/mshr/lint.vlt
dv/unit/mshr/tb_mshr.sv
dv/unit/mshr/tb_mshr_directed.sv
