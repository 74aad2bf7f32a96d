# -----------------------------------------------------------------------------
# report.tcl : worst setup paths of one flow stage
# -----------------------------------------------------------------------------
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(DH_STAGE)] ? $::env(DH_STAGE) : "2_floorplan"}]
load_design $stage.odb $stage.sdc
if { $stage != "2_floorplan" } { estimate_parasitics -placement }
puts "WNS [sta::worst_slack -max] TNS [sta::total_negative_slack -max]"
set ends [sta::endpoint_violation_count max]
puts "violating endpoints $ends"
report_design_area
report_checks -path_delay max -group_path_count 12 -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout cap slew} -digits 0 -format end
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout} -digits 0
