# ============================================================================
# tools.mk
# Tool commands for elaboration, synthesis and layout
# ============================================================================

GATESYN ?= gatesyn

include tools/synth.mk

ELAB_FLAGS := lint --top bmj_cde_top --rules chip --no-latches -f rtl/top.f

.PHONY: elab-small elab-large

elab-small:
	@$(CHECK) elab-small $(GATESYN) $(ELAB_FLAGS) $(SMALL_PARAMS)

elab-large:
	@$(CHECK) elab-large $(GATESYN) $(ELAB_FLAGS) $(LARGE_PARAMS)