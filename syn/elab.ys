# -----------------------------------------------------------------------------
# elab.ys : whole-design elaboration and structural checks
# -----------------------------------------------------------------------------
# dh_port_table nests its per-entry loops past the default unroll limit of 4000
read_slang -f rtl/dh_top.f --top dh_top --unroll-limit=100000
hierarchy -check -top dh_top
proc
opt_clean
# no latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
# no combinational loops, undriven or multiply driven nets
check -assert
