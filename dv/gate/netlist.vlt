`verilator_config
// The generated netlist is not written to the house lint rules
lint_off -file "*/netlist/netlist_flat.v"
