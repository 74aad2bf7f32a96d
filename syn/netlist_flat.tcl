# -----------------------------------------------------------------------------
# netlist_flat.tcl : whole-design netlist as flat cell functions
# -----------------------------------------------------------------------------
yosys -import

set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]

# Verilator does not finish its module inlining on the whole netlist with the
# ASAP7 cell models, so each cell is replaced by the function of its liberty
# cell and the design is flattened. The macros stay as black boxes.
foreach name {asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
              asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
              asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty -ignore_miss_func [file join $lib_dir $name]
}
foreach name {fakeram7_256x256 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64} {
  read_liberty -lib [file join $lib_dir $name.lib]
}

read_verilog $::env(DH_NETLIST)
hierarchy -check -top dh_top

# The clock gates have no liberty function, and synthesis never uses them
select -assert-none t:ICG*
flatten -noscopeinfo
opt_clean -purge
yosys rename dh_top dh_top_netlist
write_verilog -noattr $::env(DH_FLAT_NETLIST)
