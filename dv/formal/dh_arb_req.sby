[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --top dh_arb_req_formal dh_pkg.sv dh_arb_pkg.sv dh_arb_req.sv dh_arb_req_formal.sv
prep -top dh_arb_req_formal
memory_map

[files]
../../rtl/dh_pkg.sv
../../rtl/dh_arb_pkg.sv
../../rtl/dh_arb_req.sv
dh_arb_req_formal.sv
