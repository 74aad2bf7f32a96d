`verilator_config
// The shared package declares parameters for every unit, and this bench
// elaborates only the tracker unit
lint_off -rule UNUSEDPARAM -file "*rtl/dh_pkg.sv"
