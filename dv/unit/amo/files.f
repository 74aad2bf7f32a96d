rtl/dh_pkg.sv
rtl/dh_amo.sv
dv/unit/amo/waivers.vlt
dv/unit/amo/amo_model_pkg.sv
dv/unit/amo/tb_amo.sv
