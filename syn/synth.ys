# -----------------------------------------------------------------------------
# synth.ys : whole-design synthesis for cell count and area
# -----------------------------------------------------------------------------
# The liberty files live under $FLOW_HOME, which only Tcl can read.
tcl syn/synth.tcl
