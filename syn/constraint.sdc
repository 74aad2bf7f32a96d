# -----------------------------------------------------------------------------
# constraint.sdc : 575 MHz clock and port delays for dh_top
# -----------------------------------------------------------------------------
current_design $::env(DESIGN_NAME)

# =============================================================================
# Clock
# =============================================================================
set clk_name      core_clock
set clk_port_name clk
set clk_period    1739

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# =============================================================================
# Port delays (fractions of the period)
# =============================================================================
# The minimum input delay is 0, so every hold check of a unit input is closed
# by the receiving unit on its own, against a driver that can change right at
# the clock edge. A driving unit then owes no hold margin at its outputs and
# keeps its whole output budget for setup.
set input_max_pct  0.30
set input_min_pct  0.00
set output_max_pct 0.30
set output_min_pct 0.00

set non_clock_inputs [all_inputs -no_clocks]

# The port delays are taken from the clock at one register of the design. With
# an ideal clock that adds nothing. After clock tree synthesis it adds the tree
# latency, which the neighbouring unit's launch or capture register has too.
# Without it every input path would lose the whole latency in its hold check.
# A flop is taken rather than a macro, whose clock pin can sit elsewhere in the tree.
set port_reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set port_reference [list -reference_pin $pin]
    break
  }
}

set_input_delay  -max [expr {$clk_period * $input_max_pct}]  -clock $clk_name {*}$port_reference \
  $non_clock_inputs
set_input_delay  -min [expr {$clk_period * $input_min_pct}]  -clock $clk_name {*}$port_reference \
  $non_clock_inputs
set_output_delay -max [expr {$clk_period * $output_max_pct}] -clock $clk_name {*}$port_reference \
  [all_outputs]
set_output_delay -min [expr {$clk_period * $output_min_pct}] -clock $clk_name {*}$port_reference \
  [all_outputs]

# At dh_top rst_n reaches only the two flops of the reset synchronizer, which
# take it asynchronously, so it is cut there. A unit's rst_n is driven by its
# reset stage flop in dh_top and is timed as an input, with the recovery and
# removal checks of the unit's reset tree.
if {$::env(DESIGN_NAME) eq "dh_top"} {
  set_false_path -from [get_ports rst_n]
}
