`verilator_config
// Only the design is measured. Bound checkers and testbench code stay out
coverage_off -file "*dv/*"
coverage_off -file "*rtl/*_chk.sv"

// Line counters in the victim pick make its loop look circular, which only costs speed
lint_off -rule UNOPTFLAT -file "*rtl/dh_tag_decide.sv"
