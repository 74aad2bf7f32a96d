[tasks]
depth3
depth4

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
depth3: read_slang --top dh_fifo_formal -G Depth=3 dh_fifo.sv dh_fifo_formal.sv
depth4: read_slang --top dh_fifo_formal -G Depth=4 dh_fifo.sv dh_fifo_formal.sv
prep -top dh_fifo_formal
memory_map

[files]
../../rtl/dh_fifo.sv
dh_fifo_formal.sv
