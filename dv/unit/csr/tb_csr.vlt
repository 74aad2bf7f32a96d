`verilator_config
// The testbench forces counters next to their carry and saturation limits.
lint_off -rule MULTIDRIVEN -file "*rtl/dh_csr*.sv" -match "*count_q*"
// Package constants are shared by every unit and this build uses a few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/dh_pkg.sv"
