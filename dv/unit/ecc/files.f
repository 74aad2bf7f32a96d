rtl/dh_data_ecc_pkg.sv
rtl/dh_ecc_enc.sv
rtl/dh_ecc_dec.sv
rtl/dh_ecc_chk.sv
dv/unit/ecc/tb_ecc.sv
