# -----------------------------------------------------------------------------
# synth.tcl : ASAP7 mapping of one unit or the whole design
# -----------------------------------------------------------------------------
yosys -import

set root    [file normalize [file join [file dirname [info script]] ..]]
set top     [expr {[info exists ::env(DH_SYNTH_TOP)] ? $::env(DH_SYNTH_TOP) : "dh_top"}]
set build   [file join $root [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}] synth]
set out     [file join $build $top]
set period  1739
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]

# =============================================================================
# Libraries (slow corner, RVT)
# =============================================================================
file mkdir $out
set cell_libs {}
foreach name {AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120
              SIMPLE_RVT_SS_nldm_211120} {
  set lib [file join $out asap7sc7p5t_$name.lib]
  exec gzip -dc [file join $lib_dir asap7sc7p5t_$name.lib.gz] > $lib
  lappend cell_libs $lib
}
set seq_lib [file join $lib_dir asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]
lappend cell_libs $seq_lib

set macro_libs {}
foreach name {fakeram7_256x256 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64} {
  lappend macro_libs [file join $lib_dir $name.lib]
}

foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib $lib
}

# =============================================================================
# Design
# =============================================================================
# Every unit takes its parameters from the package defaults, which are the
# default build of dh_top.
cd $root
# dh_port_table nests its per-entry loops past the default unroll limit of 4000
read_slang --unroll-limit=100000 -D SYNTHESIS -D DH_ASAP7_MACROS --ignore-assertions --top $top -f rtl/dh_top.f
hierarchy -check -top $top

# Structural checks
yosys proc
select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
check -assert

synth -top $top -flatten -noabc
check -assert

# =============================================================================
# Mapping
# =============================================================================
# The flow's own cell restrictions, so the netlist can be handed to it
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
dfflibmap -liberty $seq_lib {*}$dont_use_args
set abc_args {}
foreach lib $cell_libs {
  lappend abc_args -liberty $lib
}
# One round of the flow's speed recipe, with its fanout buffering and sizing,
# so the netlist needs no buffering before placement
set constr [file join $out abc.constr]
set fd [open $constr w]
puts $fd "set_driving_cell BUFx2_ASAP7_75t_R"
puts $fd "set_load 3.898"
close $fd
abc -script [file join $root syn abc_map.script] -constr $constr {*}$abc_args {*}$dont_use_args \
  -D $period
setundef -zero
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# =============================================================================
# Reports
# =============================================================================
set stat_args {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend stat_args -liberty $lib
}
tee -o [file join $out stat.txt] stat {*}$stat_args
tee -q -o [file join $out stat.json] stat -json {*}$stat_args
write_verilog -noexpr -noattr -nohex -nodec [file join $out netlist.v]

foreach lib $cell_libs {
  if {$lib ne $seq_lib} {
    file delete $lib
  }
}
