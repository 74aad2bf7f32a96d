# -----------------------------------------------------------------------------
# synth.ys : synthesis of one unit for cell, flop and macro counts
# -----------------------------------------------------------------------------
# The liberty files live under $FLOW_HOME, which only Tcl can read.
tcl syn/synth.tcl
