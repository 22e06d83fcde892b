# ============================================================================
# config.mk
# OpenROAD-flow-scripts settings for a unit on ASAP7
# ============================================================================
# The caller names the unit (DESIGN_NAME) and its netlist (VERILOG_FILES).

export PLATFORM        = asap7
export DESIGN_NAME    ?= bmj_apb_regs
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE        = $(dir $(DESIGN_CONFIG))constraints.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# Setup is closed at the slow corner and hold at the fast one.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_64x256.lib \
                         $(LIB_DIR)/fakeram7_256x256.lib \
                         $(LIB_DIR)/fakeregfile_64x64.lib

# ----------------------------------------------------------------------------
# Repair
# ----------------------------------------------------------------------------
# Hold is padded 10 ps past zero so that the fast corner keeps a margin after
# the last detailed-route repair.
export HOLD_SLACK_MARGIN = 10
