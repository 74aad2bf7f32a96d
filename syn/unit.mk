# -----------------------------------------------------------------------------
# unit.mk : OpenROAD flow setup for one unit of dh_top
# -----------------------------------------------------------------------------
include $(dir $(DESIGN_CONFIG))config.mk

export DESIGN_NAME        = $(DH_UNIT)
export DESIGN_NICKNAME    = $(DH_UNIT)
export VERILOG_TOP_PARAMS = $(DH_PARAMS)

# =============================================================================
# Floorplan of pin-limited units
# =============================================================================
# dh_h2drx has about 2,100 pins on 560 um2 of cells. At the default utilization its
# edge holds about 1,500 pin slots, so its core is sized for the pins instead.
ifeq ($(DH_UNIT),dh_h2drx)
export CORE_UTILIZATION   = 10
endif
