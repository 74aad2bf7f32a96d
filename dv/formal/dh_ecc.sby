[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --top dh_ecc_formal dh_data_ecc_pkg.sv dh_ecc_enc.sv dh_ecc_dec.sv dh_ecc_formal.sv
prep -top dh_ecc_formal

[files]
../../rtl/dh_data_ecc_pkg.sv
../../rtl/dh_ecc_enc.sv
../../rtl/dh_ecc_dec.sv
dh_ecc_formal.sv
