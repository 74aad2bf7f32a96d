`verilator_config
// Testbench classes keep whole transactions and read only the fields a check needs
lint_off -rule UNUSEDSIGNAL -file "*dv/*"
lint_off -rule UNUSEDPARAM -file "*dv/*"
// The data RAM backdoor flips stored bits at the falling clock edge
lint_off -rule MULTIDRIVEN -file "*rtl/dh_ram_sp.sv" -match "*mem_q*"
