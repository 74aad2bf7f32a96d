rtl/dh_ram_sp.sv
rtl/dh_ram_1r1w.sv
dv/unit/ram/tb_ram_sp_check.sv
dv/unit/ram/tb_ram_1r1w_check.sv
dv/unit/ram/tb_ram.sv
