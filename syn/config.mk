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
export GDS_ALLOW_EMPTY   = fake.*

# A RAM macro has all of its pins on one edge, 513 of them over 47 um, so
# each macro keeps a 10 um channel around it for their wires to fan out.
# With 2 um the router could not finish the 16 macros of the capture RAM.
export MACRO_PLACE_HALO = 10 10

# The window RAM places 60 small register-file macros. At the default
# utilization their channels left 3,120 um^2 of rows and too few tracks
# between them.
ifeq ($(DESIGN_NAME),bmj_ram_1r1w)
export CORE_UTILIZATION = 25
endif

# The rest of the pilot unit places the 80 register files of its data delay.
# At the default utilization the macros and their channels left 5,397 um^2
# of rows for 5,888 um^2 of cells and port buffers, and at 25% 44,681 um^2.
ifeq ($(DESIGN_NAME),bmj_pilot)
export CORE_UTILIZATION = 25
endif

# The overlap-save framer and discard have 24,648 ports, a capture
# controller of the estimator 12,305, the rest of the estimator some 10,000
# box pins and the rest of the pilot unit 15,408, more than the default pin
# layers hold around a die of their size. Their pins take two layers each
# way, one track apart.
ifneq ($(filter bmj_os_framer bmj_os_discard bmj_est_capture bmj_est bmj_pilot,$(DESIGN_NAME)),)
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Hold repair finds 24,683 registers of the discard short of hold, nearly
# all loaded straight from its ports. At 45% the rows ran out of room for
# the hold cells, and the ports filled 99% of the pin slots.
ifeq ($(DESIGN_NAME),bmj_os_discard)
export CORE_UTILIZATION = 25
endif

# At 45% the framer's ports filled 78% of the pin slots, and the router left
# a short between two of them at the die edge on M6. At 25% they fill 58%.
ifeq ($(DESIGN_NAME),bmj_os_framer)
export CORE_UTILIZATION = 25
endif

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

# The data ports' minimum input delay takes the clock tree's latency once
# the tree is built, so the flow's own repair after the tree is replaced by
# one that runs on the new delay, with hold repair past the flow's cap.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(dir $(DESIGN_CONFIG))cts_hold.tcl
