# -----------------------------------------------------------------------------
# top_timing.tcl : unit boundary timing of the dh_top netlist
# -----------------------------------------------------------------------------
set root    [file normalize [file join [file dirname [info script]] ..]]
set netlist $::env(DH_NETLIST)
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
sta::set_thread_count [expr {[info exists ::env(JOBS)] ? $::env(JOBS) : 1}]

# =============================================================================
# Libraries (RVT, slow corner for setup, fast corner for hold) and design
# =============================================================================
# timing groups on output pins in the ASAP7 libraries, which are ignored
suppress_msg 1212
# The fast SIMPLE library gives its XOR, XNOR and half-adder cells an
# unconditional arc beside the conditional arcs that both corners have. That
# extra arc is left out, and the conditional arcs are timed at both corners.
suppress_msg 1111
# the macro libraries have one corner and are read for both
suppress_msg 1140
define_corners slow fast
foreach {corner tag} {slow SS fast FF} {
  foreach name [list AO_RVT_${tag}_nldm_211120.lib.gz INVBUF_RVT_${tag}_nldm_220122.lib.gz \
                  OA_RVT_${tag}_nldm_211120.lib.gz SIMPLE_RVT_${tag}_nldm_211120.lib.gz \
                  SEQ_RVT_${tag}_nldm_220123.lib] {
    read_liberty -corner $corner [file join $lib_dir asap7sc7p5t_$name]
  }
  foreach name {fakeram7_256x256 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64} {
    read_liberty -corner $corner [file join $lib_dir $name.lib]
  }
}
read_verilog $netlist
link_design dh_top

# A module the netlist names but does not define would be linked as an empty box
set libraries [sta::library_iterator]
while {[$libraries has_next]} {
  foreach cell [[$libraries next] find_cells_matching * 0 0] {
    if {[$cell is_leaf] && [$cell liberty_cell] eq "NULL"} {
      error "no library cell or module for [$cell name]"
    }
  }
}
$libraries finish
set ::env(DESIGN_NAME) dh_top
read_sdc [file join $root syn constraint.sdc]

# The recovery and removal checks of the reset pins fall in a path group of
# their own, which is reported apart below, because the reset net of each unit
# is not buffered before placement. The data checks are those of the clock's
# path group.
set sta_recovery_removal_checks_enabled 1
set sta_preset_clr_arcs_enabled         0
set data_group [get_property [lindex [all_clocks] 0] name]

# =============================================================================
# Unit instances
# =============================================================================
# Every unit instance of the synthesis hierarchy report must be a module of
# its own here, or its boundary would go unreported.
set expected {}
set fd [open [file join [file dirname $netlist] hierarchy.txt]]
foreach line [lrange [split [string trim [read $fd]] "\n"] 1 end] {
  set instance [lindex $line 0]
  if {$instance ne "-"} {
    lappend expected $instance
  }
}
close $fd

set units {}
set glue {}
set members [dict create]
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    set unit [get_full_name $cell]
    lappend units $unit
    set children [$cell child_iterator]
    while {[$children has_next]} {
      dict lappend members $unit [$children next]
    }
    $children finish
  } else {
    lappend glue $cell
  }
}
set units [lsort -dictionary $units]
if {[llength $expected] == 0 || [lsort -dictionary $expected] ne $units} {
  error "unit instances [join $units] differ from the synthesis report [join $expected]"
}

# Startpoints by group: each instance's own cells, the top's glue and the inputs
set sources [list (inputs) [all_inputs -no_clocks] (dh_top) $glue]
foreach unit $units {
  lappend sources $unit [dict get $members $unit]
}

# Endpoints by group, from the first name of the hierarchical path
proc group_of {pin} {
  set name [get_full_name $pin]
  set slash [string first / $name]
  if {$slash < 0} {
    return (outputs)
  }
  set head [string range $name 0 [expr {$slash - 1}]]
  return [expr {$head in $::units ? $head : "(dh_top)"}]
}

# =============================================================================
# Repair of the netlist
# =============================================================================
# The synthesis leaves a copy of its mapping recipe beside the netlist. Its
# buffering and sizing steps are the only repair the netlist has had, because
# no OpenROAD repair runs before this report.
set recipe [file join [file dirname $netlist] abc_map.script]
set repair_steps {}
if {[file exists $recipe]} {
  set fd [open $recipe]
  foreach line [split [read $fd] "\n"] {
    set line [string trim $line]
    if {[lindex $line 0] in {buffer upsize dnsize}} {
      lappend repair_steps $line
    }
  }
  close $fd
}
if {![file exists $recipe]} {
  set repair "unknown, no mapping recipe beside the netlist"
} elseif {[llength $repair_steps] == 0} {
  set repair "none, the mapping recipe neither buffers nor sizes"
} else {
  set repair "ABC in synthesis ([join $repair_steps {; }])"
}
puts "Netlist repair: $repair."
puts "No repair_design or repair_timing of OpenROAD has run on it."
puts ""

# =============================================================================
# Whole design
# =============================================================================
set endpoints [sta::endpoint_count]
if {$endpoints == 0} {
  error "no constrained endpoint"
}
# Worst slack, total negative slack and violating endpoints of the data checks.
# A search frees the path ends of the search before it, so every value is
# taken from a path end before the next search.
proc data_summary {title delay corner} {
  global data_group endpoints
  set worst [[lindex [find_timing_paths -path_group $data_group -path_delay $delay \
                        -corner $corner -group_path_count 1 -endpoint_path_count 1] 0] slack]
  set total 0.0
  set count 0
  foreach path_end [find_timing_paths -path_group $data_group -path_delay $delay -corner $corner \
                      -group_path_count $endpoints -endpoint_path_count 1 -slack_max 0] {
    set total [expr {$total + [$path_end slack]}]
    incr count
  }
  puts $title
  puts [format "  %-28s %10s ps" "worst slack" [sta::format_time $worst 1]]
  puts [format "  %-28s %10s ps" "total negative slack" [sta::format_time $total 1]]
  puts [format "  %-28s %10d" "violating endpoints" $count]
}

data_summary "Whole design, setup at the slow corner" max slow
puts [format "  %-28s %10d" "endpoints" $endpoints]
puts ""
data_summary "Whole design, hold at the fast corner" min fast

# =============================================================================
# Worst path across each boundary
# =============================================================================
# One search per source group, with the worst path from that group to every
# endpoint. The worst over an end group is then the worst crossing path, even
# where a worse path from inside the end group reaches the same endpoint.
proc boundary_paths {delay corner} {
  global sources endpoints data_group
  set worst [dict create]
  foreach {group starts} $sources {
    if {[llength $starts] == 0} {
      continue
    }
    foreach path_end [find_timing_paths -from $starts -path_group $data_group -path_delay $delay \
                        -corner $corner -group_path_count $endpoints -endpoint_path_count 1] {
      set end_group [group_of [$path_end pin]]
      if {$end_group eq $group} {
        continue
      }
      set slack [$path_end slack]
      set key [list $group $end_group]
      if {![dict exists $worst $key] || $slack < [lindex [dict get $worst $key] 0]} {
        set start [[[$path_end path] start_path] pin]
        dict set worst $key [list $slack [get_full_name $start] [get_full_name [$path_end pin]]]
      }
    }
  }
  return $worst
}

proc print_boundaries {title worst} {
  set rows {}
  dict for {key value} $worst {
    lappend rows [list {*}$key {*}$value]
  }
  puts ""
  puts "$title, [dict size $worst] pairs, worst first"
  puts [format "  %-18s %-18s %10s  %s" from to "slack (ps)" "startpoint -> endpoint"]
  foreach row [lsort -real -index 2 $rows] {
    lassign $row from to slack start end
    puts [format "  %-18s %-18s %10s  %s -> %s" $from $to [sta::format_time $slack 1] $start $end]
  }
}

set setup_worst [boundary_paths max slow]

# A unit without a single crossing path means the netlist is not what the
# hierarchy report says.
foreach unit $units {
  set seen 0
  dict for {key value} $setup_worst {
    if {$unit in $key} {
      set seen 1
    }
  }
  if {!$seen} {
    error "no path crosses the boundary of $unit"
  }
}

print_boundaries "Worst setup path across each boundary, slow corner" $setup_worst

# Hold across the boundaries
# The unit runs close the hold of their own inputs against a minimum input
# delay of 0. Here the whole path is timed, from the launching flop of one
# unit to the capturing flop of the next, without the hold buffers of either
# layout.
print_boundaries "Worst hold path across each boundary, fast corner" [boundary_paths min fast]

# =============================================================================
# Reset release
# =============================================================================
# The synchronized reset clears one stage flop per unit instance in dh_top,
# and each stage flop drives the reset pins of its unit. The recovery check
# is made at the slow corner and the removal check at the fast corner. The
# reset net of a unit is not buffered before placement, so its single driver
# loads every reset pin of the unit here.
set async_groups [dict create]
foreach pin [all_registers -async_pins] {
  dict lappend async_groups [group_of $pin] $pin
}

# Slack and startpoint of the worst path to the pins, or nothing
proc worst_async {pins delay corner} {
  set worst {}
  foreach path_end [find_timing_paths -to $pins -path_delay $delay -corner $corner \
                      -group_path_count 1 -endpoint_path_count 1] {
    set slack [$path_end slack]
    if {$worst eq {} || $slack < [lindex $worst 0]} {
      set worst [list $slack [get_full_name [[[$path_end path] start_path] pin]]]
    }
  }
  return $worst
}

proc slack_text {worst} {
  return [expr {$worst eq {} ? "none" : [sta::format_time [lindex $worst 0] 1]}]
}

puts ""
puts "Reset release, worst recovery (slow corner) and removal (fast corner) by unit"
puts [format "  %-18s %6s %12s %12s  %s" unit pins "recovery" "removal" "startpoint of the worst recovery path"]
foreach group [lsort -dictionary [dict keys $async_groups]] {
  set pins [dict get $async_groups $group]
  set recovery [worst_async $pins max slow]
  set removal [worst_async $pins min fast]
  set start [expr {$recovery eq {} ? "-" : [lindex $recovery 1]}]
  puts [format "  %-18s %6d %12s %12s  %s" $group [llength $pins] [slack_text $recovery] \
          [slack_text $removal] $start]
}

puts ""
puts "Not modeled: placement, wire parasitics, the buffering of the reset nets and"
puts "the hold buffers of the unit layouts. The clock is ideal, so every unit is"
puts "taken to see the clock edge at the same time. The differences between the"
puts "latencies of separately built clock trees would need a layout of the whole"
puts "design, which is not made, so the hold check across the unit boundaries"
puts "does not cover them."
