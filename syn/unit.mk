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

# =============================================================================
# Hold repair margin
# =============================================================================
# dh_amo misses hold and removal at the fast corner by 2.8 ps after detailed route
# when clock tree synthesis repairs hold to 0 ps, so its repair aims 10 ps higher.
ifeq ($(DH_UNIT),dh_amo)
export HOLD_SLACK_MARGIN  = 10
endif
