`verilator_config
// Testbench classes keep whole transactions and read only the fields a check needs
lint_off -rule UNUSEDSIGNAL -file "*dv/*"
lint_off -rule UNUSEDPARAM -file "*dv/*"
