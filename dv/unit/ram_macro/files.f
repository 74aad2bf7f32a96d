+define+DH_ASAP7_MACROS
rtl/dh_ram_sp.sv
rtl/dh_ram_1r1w.sv
dv/unit/ram/asap7/fakeram7_256x256.sv
dv/unit/ram/asap7/fakeram_256x64.sv
dv/unit/ram/asap7/fakeregfile_64x64.sv
dv/unit/ram/asap7/fakeregfile_128x64.sv
dv/unit/ram/tb_ram_sp_check.sv
dv/unit/ram/tb_ram_1r1w_check.sv
dv/unit/ram/tb_ram.sv
