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
set input_max_pct  0.30
set input_min_pct  0.05
set output_max_pct 0.30
set output_min_pct 0.00

set non_clock_inputs [all_inputs -no_clocks]

set_input_delay  -max [expr {$clk_period * $input_max_pct}]  -clock $clk_name $non_clock_inputs
set_input_delay  -min [expr {$clk_period * $input_min_pct}]  -clock $clk_name $non_clock_inputs
set_output_delay -max [expr {$clk_period * $output_max_pct}] -clock $clk_name [all_outputs]
set_output_delay -min [expr {$clk_period * $output_min_pct}] -clock $clk_name [all_outputs]

# rst_n is cut. At dh_top it only reaches the reset synchronizer. In a unit it
# is the synchronized reset, which stays unbuffered until placement, so the
# unit runs time data pins only and make no reset recovery or removal check.
set_false_path -from [get_ports rst_n]
