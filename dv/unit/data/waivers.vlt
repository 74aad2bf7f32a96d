`verilator_config
// The shared package declares parameters for every unit, and a unit bench
// elaborates only a few of them
lint_off -rule UNUSEDPARAM -file "*rtl/dh_pkg.sv"
// The error-injection backdoor writes the RAM model between clock edges
lint_off -rule MULTIDRIVEN -file "*rtl/dh_ram_sp.sv" -match "*mem_q*"
