# ============================================================================
# tools.mk
# Tool commands for elaboration, synthesis and layout
# ============================================================================

GATESYN ?= gatesyn

include tools/synth.mk
include tools/gls.mk

# The macro models are for simulation, so the check keeps the macros as boxes
ELAB_LIST  ?= rtl/top.f
ELAB_FLAGS := lint --top bmj_cde_top --rules chip --no-latches $(addprefix --blackbox ,$(MACROS)) \
              -f $(ELAB_LIST)

.PHONY: elab-small elab-large

elab-small:
	@$(CHECK) elab-small $(GATESYN) $(ELAB_FLAGS) $(SMALL_PARAMS) || true

elab-large:
	@$(CHECK) elab-large $(GATESYN) $(ELAB_FLAGS) $(LARGE_PARAMS) || true
# ----------------------------------------------------------------------------
# Top-level tests in the second simulator
# ----------------------------------------------------------------------------
# Poppy compiles the top in seconds and runs the same testbench with the bound
# checkers. CI runs four short small-build tests in it, one thread each, which
# hold the bank-swap and estimator-grant assertions of the formal proofs. The
# long scenarios and the large build run outside CI, on several threads. A run
# takes about 2.5 GB for the short tests and 5 GB for a scenario.
TB_SIM      := tools/sim_top.sh
SIM2_TESTS  ?= latency random_a channel_reset_a idle_reset
LARGE_TESTS ?= latency_large qam16_cd_large
SIM2_JOBS   ?= $(call min,$(JOBS),$(shell echo $$(( $(MEM_GB) / 6 ))))

# One make job per test, so CI's job limit holds them
SIM2_TARGETS := $(addprefix sim2-,$(SIM2_TESTS))

.PHONY: test-sim2 test-long-sim2 test-large $(SIM2_TARGETS)

test-sim2: $(SIM2_TARGETS)

$(SIM2_TARGETS): sim2-%:
	@BMJ_TB_SIM=$(TB_SIM) SIM_THREADS=1 BMJ_CHECK_DIRS=$(BUILD)/sim2/$* \
	  $(CHECK) sim2-$* bash dv/tb/run.sh $(BUILD)/sim2/$* small $* || true

test-long-sim2:
	@printf '%s\n' $(LONG_TESTS) $(LONG_EXTRA_TESTS) | xargs -P $(SIM2_JOBS) -I{} \
	  env BMJ_TB_SIM=$(TB_SIM) $(CHECK) sim2-{} bash dv/tb/run.sh $(BUILD)/sim2/{} long {} || true

test-large:
	@printf '%s\n' $(LARGE_TESTS) | xargs -P $(SIM2_JOBS) -I{} \
	  env BMJ_TB_SIM=$(TB_SIM) $(CHECK) top-{} bash dv/tb/run.sh $(BUILD)/large/{} large {} || true
