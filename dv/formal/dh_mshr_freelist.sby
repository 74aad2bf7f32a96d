[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top dh_mshr_freelist_formal -G NumTrackers=4 dh_pkg.sv dh_mshr_freelist.sv dh_mshr_freelist_formal.sv
prep -top dh_mshr_freelist_formal
memory_map

[files]
../../rtl/dh_pkg.sv
../../rtl/dh_mshr_freelist.sv
dh_mshr_freelist_formal.sv
