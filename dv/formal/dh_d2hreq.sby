[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --top dh_d2hreq_formal dh_pkg.sv dh_d2hreq.sv dh_d2hreq_formal.sv
prep -top dh_d2hreq_formal
memory_map

[files]
../../rtl/dh_pkg.sv
../../rtl/dh_d2hreq.sv
dh_d2hreq_formal.sv
