# -----------------------------------------------------------------------------
# config.mk : OpenROAD flow setup for dh_top in ASAP7
# -----------------------------------------------------------------------------
DH_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# =============================================================================
# Design
# =============================================================================
export PLATFORM           = asap7
export DESIGN_NAME        = dh_top
export DESIGN_NICKNAME    = dh_top

export VERILOG_FILES      = $(addprefix $(DH_ROOT)/,$(shell sed 's/\#.*//' $(DH_ROOT)/rtl/dh_top.f))
export VERILOG_DEFINES    = -D DH_ASAP7_MACROS
export SDC_FILE           = $(DH_ROOT)/syn/constraint.sdc

# =============================================================================
# Synthesis
# =============================================================================
export SYNTH_HDL_FRONTEND = slang
# dh_port_table nests its per-entry loops past the default unroll limit of 4000
export SYNTH_SLANG_ARGS   = --unroll-limit=100000
export SYNTH_ARGS         = -noabc
# The 128 x 67 tracker entry table has eleven read ports, so it stays in flops
# rather than a 1R1W macro, and it is larger than the flow's default memory limit.
export SYNTH_MEMORY_MAX_BITS = 16384
export ADDER_MAP_FILE    :=

# =============================================================================
# Corners
# =============================================================================
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Memory macros
# =============================================================================
DH_MACROS                 = fakeram7_256x256 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS    = $(foreach m,$(DH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(DH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY    = fake.*

# =============================================================================
# Floorplan and placement
# =============================================================================
export CORE_UTILIZATION   = 35
export PLACE_DENSITY      = 0.55
export MACRO_PLACE_HALO   = 2 2
