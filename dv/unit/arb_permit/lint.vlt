`verilator_config
// The shared package declares parameters for every unit, and a unit bench
// elaborates only a few of them
lint_off -rule UNUSEDPARAM -file "*rtl/dh_pkg.sv"
// The bench drives at the falling edge with blocking updates
lint_off -rule BLKSEQ -file "*dv/unit/arb_permit/*"
lint_off -rule BLKSEQ -file "*dv/unit/arb_common/*"
// The bench reads only the outputs it checks
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/arb_permit/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/arb_common/*"
