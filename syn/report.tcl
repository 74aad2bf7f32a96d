# -----------------------------------------------------------------------------
# report.tcl : worst paths and corner slacks of one flow stage
# -----------------------------------------------------------------------------
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(DH_STAGE)] ? $::env(DH_STAGE) : "2_floorplan"}]
load_design $stage.odb $stage.sdc

# Parasitics
# The final stage reads the extraction of the flow's final report, so its
# slacks are those of the routed wires.
if {$stage eq "6_final"} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} elseif {$stage ne "2_floorplan"} {
  estimate_parasitics -placement
}

# Summary
puts "WNS [sta::worst_slack -max] TNS [sta::total_negative_slack -max]"
set ends [sta::endpoint_violation_count max]
puts "violating endpoints $ends"
puts "hold violating endpoints [sta::endpoint_violation_count min]"
foreach corner $::env(CORNERS) {
  puts [format "corner %-3s setup %9.1f hold %9.1f" $corner \
          [sta::worst_slack -max -corner $corner] [sta::worst_slack -min -corner $corner]]
}

# Reset release
# Recovery and removal of the asynchronous reset and set pins, which the setup
# and hold figures above include. At floorplan the reset net of a unit is
# neither buffered nor wired, so the checks see only the input delay of rst_n.
proc worst_async {pins delay corner} {
  set worst {}
  if {[llength $pins] > 0} {
    foreach path_end [find_timing_paths -to $pins -path_delay $delay -corner $corner \
                        -group_path_count 1 -endpoint_path_count 1] {
      set slack [sta::time_sta_ui [$path_end slack]]
      if {$worst eq {} || $slack < $worst} {
        set worst $slack
      }
    }
  }
  return [expr {$worst eq {} ? "none" : [format %.1f $worst]}]
}

set async_pins [all_registers -async_pins]
puts "asynchronous reset and set pins [llength $async_pins]"
foreach corner $::env(CORNERS) {
  puts [format "reset %-3s recovery %9s removal %9s" $corner \
          [worst_async $async_pins max $corner] [worst_async $async_pins min $corner]]
}
report_design_area

# Worst paths
report_checks -path_delay max -group_path_count 12 -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout cap slew} -digits 0 -format end
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout} -digits 0
report_checks -path_delay min -group_path_count 3 -endpoint_path_count 1 -fields {fanout} -digits 0
if {[llength $async_pins] > 0} {
  report_checks -path_delay max -to $async_pins -group_path_count 1 -endpoint_path_count 1 -fields {fanout} -digits 0
  report_checks -path_delay min -to $async_pins -group_path_count 1 -endpoint_path_count 1 -fields {fanout} -digits 0
}
