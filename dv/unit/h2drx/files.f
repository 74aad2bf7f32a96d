rtl/dh_pkg.sv
rtl/dh_mshr_pkg.sv
rtl/dh_h2drx.sv
rtl/dh_h2drx_chk.sv
dv/unit/h2drx/lint.vlt
dv/unit/h2drx/tb_h2drx.sv
