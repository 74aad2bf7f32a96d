`verilator_config
// The shared package declares parameters for every unit, and a unit bench
// elaborates only a few of them
lint_off -rule UNUSEDPARAM -file "*rtl/dh_pkg.sv"
// The bench models run in clocked processes with blocking updates of their own state
lint_off -rule BLKSEQ -file "*dv/unit/port/*"
// The bench reads only the message fields it checks
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/port/*"
// Class members are set through handles, which lint does not follow
lint_off -rule UNDRIVEN -file "*dv/unit/port/tb_port_pkg.sv"
// The package holds the transaction classes as well
lint_off -rule DECLFILENAME -file "*dv/unit/port/tb_port_pkg.sv"
// The pipeline model clears its state on the reset edge
lint_off -rule SYNCASYNCNET -file "*dv/unit/port/tb_port.sv"
