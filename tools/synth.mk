# ============================================================================
# synth.mk
# Unit synthesis, timing and layout on ASAP7
# ============================================================================
# Included from tools.mk. Needs FLOW_HOME (OpenROAD-flow-scripts) in the
# environment.

SYN_BUILD ?= $(BUILD)/syn
SYN_UNITS ?= $(shell awk '/^\# Reduced sizes/ {exit} !/^\#/ && NF {print $$1}' syn/units.txt)
PNR_UNITS ?= regs cd_coef fec_framer bps_dist os_framer os_discard ram_hold ram_capture \
             ram_spectrum ram_window farrow_s4 adc_if_s16 cd_mult_b8 fft_fwd16 fft_inv16 \
             est_capture est_rest_glue channel_glue top_glue ted_b32 foe_s8 bps_s16 mimo_s4_g1_glue \
             mimo_slice_s1 dbp_s8 pilot_rotate pilot_phase pilot_track pilot_ctrl pilot_rest_glue \
             pilot_scan

# Units run side by side, each on SYNTH_THREADS or PNR_CORES threads
FLOW_JOBS ?= 1

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7_DIR)/lib/NLDM
ASAP7_SET := SEQ_RVT_%_nldm_220123.lib AO_RVT_%_nldm_211120.lib.gz \
             INVBUF_RVT_%_nldm_220122.lib.gz OA_RVT_%_nldm_211120.lib.gz \
             SIMPLE_RVT_%_nldm_211120.lib.gz

# RAM macros behind the wrappers. Their Liberty files come after the cells,
# because the first library read sets the time unit, and the platform gives
# one view of each, which serves both corners.
MACROS     := fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64
MACRO_LIBS := $(foreach macro,$(MACROS),$(ASAP7_LIB)/$(macro).lib)
MACRO_LEFS := $(foreach macro,$(MACROS),$(ASAP7_DIR)/lef/$(macro).lef)

export WC_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,$(subst %,SS,$(ASAP7_SET))) $(MACRO_LIBS)
export BC_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,$(subst %,FF,$(ASAP7_SET))) $(MACRO_LIBS)
export LEFS    := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef $(MACRO_LEFS)

.PHONY: synth pnr

# ----------------------------------------------------------------------------
# Synthesis and timing, unit by unit at large-build size
# ----------------------------------------------------------------------------
# A passed result of the current tree's digest is reused (unit_run.sh). The
# table decides: a row that failed, is stale or is missing fails the target.
synth:
	@mkdir -p $(SYN_BUILD)
	@printf '%s\n' $(SYN_UNITS) | xargs -P $(FLOW_JOBS) -I{} \
	  $(CHECK) synth-{} tools/unit_run.sh synth {} $(SYN_BUILD) || true
	@tools/synth_table.sh $(SYN_BUILD) $(SYN_UNITS) | tee $(SYN_BUILD)/synth_table.txt; \
	  exit $${PIPESTATUS[0]}

# ----------------------------------------------------------------------------
# Layout of the small units, then equivalence of the routed netlist
# ----------------------------------------------------------------------------
pnr:
	@mkdir -p $(SYN_BUILD)/pnr
	@printf '%s\n' $(PNR_UNITS) | xargs -P $(FLOW_JOBS) -I{} \
	  $(CHECK) pnr-{} tools/unit_run.sh pnr {} $(SYN_BUILD)/pnr || true
	@tools/pnr_table.sh $(SYN_BUILD)/pnr $(PNR_UNITS) | tee $(SYN_BUILD)/pnr/pnr_table.txt; \
	  exit $${PIPESTATUS[0]}
