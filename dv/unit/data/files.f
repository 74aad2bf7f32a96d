+define+DH_RAM_BACKDOOR
rtl/dh_pkg.sv
rtl/dh_data_ecc_pkg.sv
rtl/dh_ecc_enc.sv
rtl/dh_ecc_dec.sv
rtl/dh_data_line_enc.sv
rtl/dh_ram_sp.sv
rtl/dh_amo.sv
rtl/dh_data_bank.sv
rtl/dh_data.sv
rtl/dh_data_chk.sv
rtl/dh_ecc_chk.sv
dv/unit/data/waivers.vlt
dv/unit/amo/amo_model_pkg.sv
dv/unit/data/tb_data.sv
