`verilator_config
// The shared package declares parameters for every unit, and a unit bench
// elaborates only a few of them
lint_off -rule UNUSEDPARAM -file "*rtl/dh_pkg.sv"
