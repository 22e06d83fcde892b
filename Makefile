# ============================================================================
# Makefile
# Lint, tests, elaboration and implementation of Bermejo-CDE
# ============================================================================

SHELL   := /bin/bash
BUILD   ?= build
RESULTS ?= $(BUILD)/results.txt
CHECK   := dv/check.sh $(RESULTS)
JOBS    ?= $(shell nproc)
MEM_GB  := $(shell awk '/MemAvailable/ {print int($$2 / 1048576)}' /proc/meminfo)

# Parallel simulations are capped by memory as well as cores: a small-build
# Verilator run takes about 1 GB
min = $(shell echo $$(( $(1) < $(2) ? $(1) : $(2) )) | awk '{print ($$1 < 1) ? 1 : $$1}')
TB_JOBS ?= $(call min,$(JOBS),$(shell echo $$(( $(MEM_GB) / 2 ))))

SMALL_PARAMS := -GNUM_CHANNELS=2 -GFFT_POINTS=256 -GDISP_MAX=12000
LARGE_PARAMS := -GNUM_CHANNELS=4 -GFFT_POINTS=1024 -GDISP_MAX=50000

UNITS := fft cd front mimo carrier regs est ram

include tools/tools.mk

.PHONY: all ci lint test elab formal coverage coverage-lines cover-points mutants clean \
        lint-small lint-large lint-slang test-units test-top test-long test-header trials \
        test-est-large

all: lint test elab

ci: lint test elab formal coverage mutants

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
VERILATOR_LINT := verilator --lint-only -Wall -Wno-fatal --top-module bmj_cde_top \
                  -f rtl/top.f -f rtl/chk.f rtl/lint_waivers.vlt

lint: lint-small lint-large lint-slang

lint-small:
	@$(CHECK) lint-verilator-small bash -c '$(VERILATOR_LINT) $(SMALL_PARAMS) 2>&1 | tee /dev/stderr | (! grep -q "^%Warning\|^%Error")'

lint-large:
	@$(CHECK) lint-verilator-large bash -c '$(VERILATOR_LINT) $(LARGE_PARAMS) 2>&1 | tee /dev/stderr | (! grep -q "^%Warning\|^%Error")'

lint-slang:
	@$(CHECK) lint-slang-small slang --top bmj_cde_top -f rtl/top.f $(SMALL_PARAMS) --error-limit 50
	@$(CHECK) lint-slang-large slang --top bmj_cde_top -f rtl/top.f $(LARGE_PARAMS) --error-limit 50

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test: test-units test-header test-top test-long test-sim2

# Unit tests record line and branch coverage for the coverage target
test-units:
	@for u in $(UNITS); do \
	  BMJ_COVERAGE=$(abspath $(BUILD))/coverage/data/$$u \
	    $(CHECK) unit-$$u bash dv/unit/$$u/run.sh $(BUILD)/unit/$$u || true; \
	done
	@$(CHECK) carrier-quarter-step env BPS_CASES=quarter_step_one_slip \
	  python3 dv/unit/carrier/test_bps.py $(abspath $(BUILD))/unit/carrier || true
	@$(CHECK) cd-band python3 dv/unit/cd/band_check.py $(BUILD)/unit/cd || true

test-header:
	@$(CHECK) regs-header python3 dv/unit/regs/check_header.py

# Top-level runs record the cover points that make coverage checks
TOP_COVERAGE := $(abspath $(BUILD))/coverage/top

test-top:
	@rm -rf $(TOP_COVERAGE)
	@BMJ_TB_COVERAGE=$(TOP_COVERAGE) $(CHECK) top-small bash dv/tb/run.sh $(BUILD)/top small

# Scenario runs scored against the model, on the binary that test-top built
LONG_TESTS ?= mod_change timing_drift qam16_cd zero_disp disp_max_neg disp_max_pos \
              qpsk_fo_0 qpsk_fo_p1 qpsk_fo_m1 qpsk_fo_p2 qpsk_fo_m2 qam16_fo_p2 \
              timing_drift_neg phase_noise phase_step adc_impair

test-long:
	@printf '%s\n' $(LONG_TESTS) | xargs -P $(TB_JOBS) -I{} \
	  env BMJ_TB_REUSE=1 BMJ_TB_COVERAGE=$(TOP_COVERAGE) \
	  $(CHECK) top-{} bash dv/tb/run.sh $(BUILD)/top long {} || true

# Outside CI: the estimator's 200 trials in each build, and its accuracy
# corners and sweep time in the large build. The runs in the second simulator
# (test-sim2 in CI, test-long-sim2 and test-large outside it) are in the tool
# include.
trials:
	@$(CHECK) est-trials bash dv/unit/est/trials.sh $(BUILD)/trials both

test-est-large:
	@$(CHECK) unit-est-large bash dv/unit/est/run.sh $(BUILD)/unit/est large

# ----------------------------------------------------------------------------
# Formal proofs and coverage
# ----------------------------------------------------------------------------
formal:
	@$(CHECK) formal bash dv/formal/run.sh $(BUILD)/formal

coverage: coverage-lines cover-points

coverage-lines:
	@BMJ_COVERAGE_REUSE=1 $(CHECK) coverage bash dv/coverage/run.sh $(BUILD)/coverage

cover-points:
	@$(CHECK) cover-points python3 dv/coverage/cover_points.py --build small \
	  --merged $(BUILD)/coverage/top.dat $(TOP_COVERAGE)

# ----------------------------------------------------------------------------
# Elaboration, synthesis and layout (commands in the tool include)
# ----------------------------------------------------------------------------
elab: elab-small elab-large

mutants:
	@$(CHECK) mutants python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants \
	  --jobs $(call min,$(JOBS),$(shell echo $$(( $(MEM_GB) / 3 ))))

clean:
	rm -rf $(BUILD)
