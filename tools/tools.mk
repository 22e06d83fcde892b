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
# ----------------------------------------------------------------------------
# Top-level scenarios in the second simulator
# ----------------------------------------------------------------------------
# The long scenario tests and the large build run in Poppy, which compiles the
# top in seconds. Each test gets its own folder, and several run at once.
TB_SIM      := tools/sim_top.sh
LONG_TESTS  ?= mod_change timing_drift qam16_cd zero_disp disp_max_neg disp_max_pos \
               qpsk_fo_0 qpsk_fo_p1 qpsk_fo_m1 qpsk_fo_p2 qpsk_fo_m2 qam16_fo_p2 \
               timing_drift_neg phase_noise phase_step adc_impair
LARGE_TESTS ?= latency_large qam16_cd_large
SIM_JOBS    ?= $(JOBS)

.PHONY: test-long test-large

test-long:
	@printf '%s\n' $(LONG_TESTS) | xargs -P $(SIM_JOBS) -I{} \
	  env BMJ_TB_SIM=$(TB_SIM) $(CHECK) top-{} bash dv/tb/run.sh $(BUILD)/long/{} long {} || true

test-large:
	@printf '%s\n' $(LARGE_TESTS) | xargs -P $(SIM_JOBS) -I{} \
	  env BMJ_TB_SIM=$(TB_SIM) $(CHECK) top-{} bash dv/tb/run.sh $(BUILD)/large/{} large {} || true
