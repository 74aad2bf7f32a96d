# -----------------------------------------------------------------------------
# m61.eqy : mutant row 61 against the unmutated port response stage
# -----------------------------------------------------------------------------
# The beat fields of the R start branch reach only flops that load when both
# r_load and r_start.valid hold, so the mutated condition changes no state.

[gold]
read_slang gold/dh_pkg.sv gold/dh_port_pkg.sv gold/dh_port_rsp.sv --top dh_port_rsp
prep -top dh_port_rsp
setundef -zero

[gate]
read_slang rtl/dh_pkg.sv rtl/dh_port_pkg.sv rtl/dh_port_rsp.sv --top dh_port_rsp
prep -top dh_port_rsp
setundef -zero

# the beat fields differ in cycles where no flop loads them
[match dh_port_rsp]
gold-nomatch r_done_valid
gold-nomatch beat_last
gold-nomatch beat_data
gate-nomatch r_done_valid
gate-nomatch beat_last
gate-nomatch beat_data

# the R stage is proved as one partition, with its take and load terms
[collect *]
group eng_r line_q
group eng_r eng_rvalid
group eng_r r_take
group eng_r r_load
group eng_r r_line_done

[strategy sby]
use sby
engine smtbmc yices
depth 1
