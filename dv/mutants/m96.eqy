# -----------------------------------------------------------------------------
# m96.eqy : mutant row 96 against the unmutated credit return
# -----------------------------------------------------------------------------
# The mutated enable also loads a bank's credit partition in cycles that return
# no credit. The counters of dh_arb_credit read the partition only with its
# valid bit, so the pair is proved together through m96_credit.

[gold]
read_slang gold/dh_pkg.sv gold/dh_mshr_pkg.sv gold/dh_arb_pkg.sv gold/dh_mshr_queue.sv gold/dh_mshr_release.sv gold/dh_arb_credit.sv gold/dh_arb_rotate.sv dv/mutants/m96_credit.sv --top m96_credit
prep -top m96_credit
flatten
setundef -zero

[gate]
read_slang rtl/dh_pkg.sv rtl/dh_mshr_pkg.sv rtl/dh_arb_pkg.sv rtl/dh_mshr_queue.sv rtl/dh_mshr_release.sv rtl/dh_arb_credit.sv rtl/dh_arb_rotate.sv dv/mutants/m96_credit.sv --top m96_credit
prep -top m96_credit
flatten
setundef -zero

# the returned partitions differ only in cycles without a credit
[match m96_credit]
gold-nomatch credit*
gold-nomatch u_release.mshr_arb_credit*
gold-nomatch u_credit.mshr_arb_credit*
gold-nomatch u_credit.return_part*
gate-nomatch credit*
gate-nomatch u_release.mshr_arb_credit*
gate-nomatch u_credit.mshr_arb_credit*
gate-nomatch u_credit.return_part*

[strategy sby]
use sby
engine smtbmc yices
depth 1
