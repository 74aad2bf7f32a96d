`verilator_config
// The shared package defines parameters for every unit; a unit test elaborates only a few.
lint_off -rule UNUSEDPARAM -file "*rtl/dh_pkg.sv"
// The testbench reads only the message fields it checks.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/evict/*"
// The bound checker also reads the testbench reset in disable iff
lint_off -rule SYNCASYNCNET -file "*rtl/dh_evict_chk.sv"
