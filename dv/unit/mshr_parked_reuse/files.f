rtl/dh_pkg.sv
rtl/dh_mshr_pkg.sv
rtl/dh_ram_1r1w.sv
rtl/dh_mshr_queue.sv
rtl/dh_mshr_freelist.sv
rtl/dh_mshr_cam.sv
rtl/dh_mshr_table.sv
rtl/dh_mshr_fill.sv
rtl/dh_mshr_release.sv
rtl/dh_mshr.sv
rtl/dh_mshr_queue_chk.sv
rtl/dh_mshr_chk.sv
rtl/dh_mshr_freelist_chk.sv
dv/unit/mshr_release_depth/lint.vlt
dv/unit/mshr_release_depth/tb_mshr_directed.sv
