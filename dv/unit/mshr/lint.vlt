`verilator_config
// The shared package declares parameters for every unit, and these benches
// elaborate only the tracker, host receive and request units
lint_off -rule UNUSEDPARAM -file "*rtl/dh_pkg.sv"
