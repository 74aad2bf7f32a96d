# -----------------------------------------------------------------------------
# unit.mk : OpenROAD flow setup for one unit of dh_top
# -----------------------------------------------------------------------------
include $(dir $(DESIGN_CONFIG))config.mk

export DESIGN_NAME        = $(DH_UNIT)
export DESIGN_NICKNAME    = $(DH_UNIT)
export VERILOG_TOP_PARAMS = $(DH_PARAMS)
