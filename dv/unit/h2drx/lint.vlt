`verilator_config
// The shared packages define parameters for every unit; a unit test elaborates only a few.
lint_off -rule UNUSEDPARAM -file "*rtl/dh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/dh_mshr_pkg.sv"
// The testbench reads only the message fields it checks.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/h2drx/*"
