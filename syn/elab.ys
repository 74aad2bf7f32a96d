# -----------------------------------------------------------------------------
# elab.ys : whole-design elaboration and structural checks
# -----------------------------------------------------------------------------
read_slang -f rtl/dh_top.f --top dh_top
hierarchy -check -top dh_top
proc
opt_clean
# no latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
# no combinational loops, undriven or multiply driven nets
check -assert
