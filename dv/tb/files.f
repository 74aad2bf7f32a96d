+incdir+dv/tb
+incdir+dv/tests
dv/tb/tb_waivers.vlt
dv/tb/tb_if.sv
dv/tb/tb_pkg.sv
dv/tests/tb_tests.sv
dv/tb/tb_axi_chk.sv
dv/tb/tb_host_chk.sv
dv/tb/tb_apb_chk.sv
dv/tb/tb_model_chk.sv
dv/tb/tb_bind.sv
dv/tb/tb_top.sv
