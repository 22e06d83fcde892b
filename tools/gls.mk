# ============================================================================
# gls.mk
# Netlist simulation in Poppy
# ============================================================================
# Included from tools.mk after synth.mk, whose libraries it uses. Outside CI.

GLS_BUILD     ?= $(BUILD)/gls
GLS_UNITS     ?= regs fec_framer cd_coef
GLS_TOP_TESTS ?= latency global_reset channel_reset_a

.PHONY: gls

# ----------------------------------------------------------------------------
# Unit testbenches and reset from unknown state on each unit's netlist, then
# top-level tests with those netlists in the small top
# ----------------------------------------------------------------------------
gls:
	@mkdir -p $(GLS_BUILD)
	@status=0; \
	for unit in $(GLS_UNITS); do \
	  $(CHECK) gls-$$unit tools/gls_unit.sh $$unit $(GLS_BUILD) || status=1; \
	done; \
	$(CHECK) gls-top tools/gls_top.sh $(GLS_BUILD)/top $(GLS_TOP_TESTS) || status=1; \
	exit $$status
