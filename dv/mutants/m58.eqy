# -----------------------------------------------------------------------------
# m58.eqy : mutant row 58 against the unmutated snoop queue
# -----------------------------------------------------------------------------
# An out-of-range bit select reads as X, and an if on X takes its else branch,
# so undefined bits are tied to 0 in both designs to keep that reading.

[gold]
read_slang gold/dh_pkg.sv gold/dh_snp.sv --top dh_snp
prep -top dh_snp
setundef -zero

[gate]
read_slang rtl/dh_pkg.sv rtl/dh_snp.sv --top dh_snp
prep -top dh_snp
setundef -zero

# wide buses proved one partition each
[collect *]
group snp_arb_op
group present_op_d
group present_op_q
group issue_vec

[strategy sby]
use sby
engine smtbmc yices
depth 1
