[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --top dh_arb_bank_formal dh_pkg.sv dh_arb_pkg.sv dh_arb_rotate.sv dh_arb_wrr.sv dh_arb_bank.sv dh_arb_bank_formal.sv
prep -top dh_arb_bank_formal
memory_map

[files]
../../rtl/dh_pkg.sv
../../rtl/dh_arb_pkg.sv
../../rtl/dh_arb_rotate.sv
../../rtl/dh_arb_wrr.sv
../../rtl/dh_arb_bank.sv
dh_arb_bank_formal.sv
