# ============================================================================
# Makefile
# Lint, tests, elaboration and implementation of Bermejo-CDE
# ============================================================================

SHELL   := /bin/bash
BUILD   ?= build
RESULTS ?= $(BUILD)/results.txt
CHECK   := dv/check.sh $(RESULTS)
JOBS    ?= $(shell nproc)

SMALL_PARAMS := -GNUM_CHANNELS=2 -GFFT_POINTS=256 -GDISP_MAX=12000
LARGE_PARAMS := -GNUM_CHANNELS=4 -GFFT_POINTS=1024 -GDISP_MAX=50000

UNITS := fft cd front mimo carrier regs est

include tools/tools.mk

.PHONY: all ci lint test elab formal coverage mutants clean \
        lint-small lint-large lint-slang test-units test-top test-header test-large trials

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
test: test-units test-header test-top test-long

# Unit tests record line and branch coverage for the coverage target
test-units:
	@for u in $(UNITS); do \
	  BMJ_COVERAGE=$(abspath $(BUILD))/coverage/data/$$u \
	    $(CHECK) unit-$$u bash dv/unit/$$u/run.sh $(BUILD)/unit/$$u || true; \
	done
	@$(CHECK) carrier-quarter-step env BPS_CASES=quarter_step_one_slip \
	  python3 dv/unit/carrier/test_bps.py $(abspath $(BUILD))/unit/carrier || true

test-header:
	@$(CHECK) regs-header python3 dv/unit/regs/check_header.py

test-top:
	@$(CHECK) top-small bash dv/tb/run.sh $(BUILD)/top small

# Outside CI: the estimator's 200 trials. The long scenarios and the large
# build (test-long, test-large) are in the tool include.
trials:
	@$(CHECK) est-trials bash dv/unit/est/trials.sh $(BUILD)/trials

# ----------------------------------------------------------------------------
# Formal proofs and coverage
# ----------------------------------------------------------------------------
formal:
	@$(CHECK) formal bash dv/formal/run.sh $(BUILD)/formal

coverage:
	@BMJ_COVERAGE_REUSE=1 $(CHECK) coverage bash dv/coverage/run.sh $(BUILD)/coverage

# ----------------------------------------------------------------------------
# Elaboration, synthesis and layout (commands in the tool include)
# ----------------------------------------------------------------------------
elab: elab-small elab-large

mutants:
	@$(CHECK) mutants python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
