`verilator_config
// The shared package declares parameters for every unit, and a unit bench
// elaborates only a few of them
lint_off -rule UNUSEDPARAM -file "*rtl/dh_pkg.sv"
// The bench drives and samples at the falling edge with blocking updates
lint_off -rule BLKSEQ -file "*dv/unit/port_review/*"
// The bench reads only the message fields it checks
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/port_review/*"
// The pipeline model clears its state while the synchronized reset is low
lint_off -rule SYNCASYNCNET -file "*dv/unit/port_review/*"
