[options]
mode prove
depth 5
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top dh_arb_credit_formal -G NumTrackers=4 -G CheckPool=1 dh_pkg.sv dh_arb_pkg.sv dh_arb_rotate.sv dh_arb_credit.sv dh_arb_credit_formal.sv
prep -top dh_arb_credit_formal
memory_map

[files]
../../rtl/dh_pkg.sv
../../rtl/dh_arb_pkg.sv
../../rtl/dh_arb_rotate.sv
../../rtl/dh_arb_credit.sv
dh_arb_credit_formal.sv
