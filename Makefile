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

# Parallel jobs are capped by memory as well as cores. A small-build
# Verilator run takes about 1 GB and a mutant's unit build up to 3 GB, so CI
# allows one job per core and per 3 GB of free memory.
min = $(shell echo $$(( $(1) < $(2) ? $(1) : $(2) )) | awk '{print ($$1 < 1) ? 1 : $$1}')
CI_JOBS ?= $(call min,$(JOBS),$(shell echo $$(( ($(MEM_GB) - 1) / 3 ))))

# Verilator's C++ compiles through ccache where it is installed, so the
# mutant copies and their clean runs share every file that an edit leaves
# alone. The cache lives in the build folder, and its cap bounds the disk it
# takes. The precompiled headers that a full run stores hold most of it.
ifneq ($(shell command -v ccache),)
export OBJCACHE       ?= ccache
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_MAXSIZE ?= 1G
endif

SMALL_PARAMS := -GNUM_CHANNELS=2 -GFFT_POINTS=256 -GDISP_MAX=12000
LARGE_PARAMS := -GNUM_CHANNELS=4 -GFFT_POINTS=1024 -GDISP_MAX=50000

UNITS := fft cd front mimo carrier regs est ram dbp pilot

include tools/tools.mk
include dv/tb/tests.mk

.PHONY: all ci ci-checks ci-check-names ci-targets lint test elab formal coverage coverage-lines cover-points \
        mutants plants clean lint-small lint-large lint-slang lint-slang-small lint-slang-large \
        test-units test-top test-long test-long-extra test-long-pilot test-header trials carrier-quarter-step \
        test-est-large cd-band

all: lint test elab

# ----------------------------------------------------------------------------
# Continuous integration
# ----------------------------------------------------------------------------
# The checks run side by side under one job limit, CI_JOBS. Every check
# records its own result, so one that fails stops no other, and the summary
# then counts them. A check of CI_CHECKS without a result counts as failed.
# A watch records the peak size of the build folder meanwhile.
CI_CHECKS  = top-small $(addprefix top-,$(LONG_TESTS) $(PILOT_CI_TESTS)) mutants \
             $(addprefix unit-,$(UNITS)) carrier-quarter-step cd-band regs-header \
             $(addprefix sim2-,$(SIM2_TESTS)) formal \
             lint-verilator-small lint-verilator-large lint-slang-small lint-slang-large \
             elab-small elab-large coverage cover-points unit-est-meet unit-est-grant
DISK_PEAK  := $(BUILD)/disk_peak.txt
SUMMARY    = python3 dv/summary.py $(RESULTS) doc/known_issues.rst --peak $(DISK_PEAK) \
             --expect "$(CI_CHECKS)"

ci: ci-checks
	@$(SUMMARY)

ci-checks:
	@rm -f $(RESULTS) $(DISK_PEAK)
	@mkdir -p $(BUILD)
	@bash dv/disk_watch.sh $(BUILD) $(DISK_PEAK) $$$$ > /dev/null 2>&1 & \
	  $(MAKE) --no-print-directory -k -j$(CI_JOBS) CI_JOBS=$(CI_JOBS) ci-targets || true

ci-check-names:
	@echo $(CI_CHECKS)

# The longest chain first: the top-level build, its tests and the cover points
ci-targets: test-top test-long mutants test-units test-header test-sim2 formal lint elab coverage

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
VERILATOR_LINT := verilator --lint-only -Wall -Wno-fatal --top-module bmj_cde_top \
                  -f rtl/top.f -f rtl/chk.f rtl/lint_waivers.vlt

lint: lint-small lint-large lint-slang

lint-small:
	@$(CHECK) lint-verilator-small bash -c '$(VERILATOR_LINT) $(SMALL_PARAMS) 2>&1 | tee /dev/stderr | (! grep -q "^%Warning\|^%Error")' || true

lint-large:
	@$(CHECK) lint-verilator-large bash -c '$(VERILATOR_LINT) $(LARGE_PARAMS) 2>&1 | tee /dev/stderr | (! grep -q "^%Warning\|^%Error")' || true

SLANG_LINT := slang --top bmj_cde_top -f rtl/top.f -f rtl/chk.f --error-limit 50

lint-slang: lint-slang-small lint-slang-large

lint-slang-small:
	@$(CHECK) lint-slang-small $(SLANG_LINT) $(SMALL_PARAMS) || true

lint-slang-large:
	@$(CHECK) lint-slang-large $(SLANG_LINT) $(LARGE_PARAMS) || true

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test: test-units test-header test-top test-long test-sim2

# Unit tests record line and branch coverage for the coverage target, and
# their results in RECORDS for the mutant runner. Every check recipe ends in
# "|| true", because the check has written its result and the checks after
# it must still run.
UNIT_TARGETS := $(addprefix unit-,$(UNITS))
RECORDS      := $(BUILD)/records
.PHONY: $(UNIT_TARGETS)

test-units: $(UNIT_TARGETS) carrier-quarter-step cd-band unit-est-meet unit-est-grant

$(UNIT_TARGETS): unit-%:
	@BMJ_COVERAGE=$(abspath $(BUILD))/coverage/data/$* BMJ_CHECK_DIRS=$(BUILD)/unit/$* \
	  BMJ_CHECK_RECORD=$(RECORDS)/unit-$*.json \
	  $(CHECK) unit-$* bash dv/unit/$*/run.sh $(BUILD)/unit/$* || true

carrier-quarter-step: unit-carrier
	@$(CHECK) carrier-quarter-step env BPS_CASES=quarter_step_one_slip \
	  python3 dv/unit/carrier/test_bps.py $(abspath $(BUILD))/unit/carrier || true

# Estimator requests that meet a reset, a falling BUSY or each other
.PHONY: unit-est-meet
unit-est-meet:
	@BMJ_CHECK_DIRS=$(BUILD)/unit/est-meet BMJ_CHECK_RECORD=$(RECORDS)/unit-est-meet.json \
	  $(CHECK) unit-est-meet bash dv/unit/est/run.sh $(BUILD)/unit/est-meet meet || true

# Grant order and wait with four channels requesting while one resets
.PHONY: unit-est-grant
unit-est-grant:
	@BMJ_CHECK_DIRS=$(BUILD)/unit/est-grant BMJ_CHECK_RECORD=$(RECORDS)/unit-est-grant.json \
	  $(CHECK) unit-est-grant bash dv/unit/est/run.sh $(BUILD)/unit/est-grant grant || true

# Pilot scan against the reference model
.PHONY: unit-pilot-scan
unit-pilot-scan:
	@BMJ_CHECK_DIRS=$(BUILD)/unit/pilot-scan BMJ_CHECK_RECORD=$(RECORDS)/unit-pilot-scan.json \
	  $(CHECK) unit-pilot-scan bash dv/unit/pilot/scan/run.sh $(BUILD)/unit/pilot-scan || true

# Tone response inside the band edge, from the banks that the unit run dumped
cd-band: unit-cd
	@$(CHECK) cd-band python3 dv/unit/cd/band_check.py $(BUILD)/unit/cd || true

test-header:
	@$(CHECK) regs-header python3 dv/unit/regs/check_header.py || true

# Top-level runs record the cover points that make coverage checks
TOP_COVERAGE := $(abspath $(BUILD))/coverage/top

test-top:
	@rm -rf $(TOP_COVERAGE)
	@BMJ_TB_COVERAGE=$(TOP_COVERAGE) BMJ_CHECK_DIRS=$(BUILD)/top \
	  $(CHECK) top-small bash dv/tb/run.sh $(BUILD)/top small || true

# Scenario runs scored against the model, on the binary that test-top built.
# CI runs LONG_TESTS, which keep at least one scenario of every feature:
# dispersion at both limits and zero, QPSK and 16QAM, offsets at both capture
# edges, timing drift, ADC impairments, phase noise, a phase step, a
# modulation change, an X/Y phase at the start of DD, backpropagation on a
# nonlinear link and a backpropagation coefficient step. test-long-extra runs
# the rest, outside CI.
LONG_TESTS       ?= qam16_cd qam16_xy_phase disp_max_neg zero_disp qpsk_fo_m2 qam16_fo_p2 \
                    timing_drift adc_impair phase_noise phase_step mod_change dbp_nl dbp_xi_step
LONG_EXTRA_TESTS ?= disp_max_pos qpsk_fo_0 qpsk_fo_p1 qpsk_fo_m1 qpsk_fo_p2 timing_drift_neg \
                    dbp_long
LONG_TARGETS     := $(addprefix long-,$(LONG_TESTS) $(LONG_EXTRA_TESTS))
.PHONY: $(LONG_TARGETS)

test-long-extra: $(addprefix long-,$(LONG_EXTRA_TESTS))

# Pilot-aided carrier recovery scenarios: a shaped link with a random
# rotation, a link without pilots, pilot COMMITs under traffic, exchanged
# outputs, a sequence change under a lock, laser phase noise, a quarter-turn
# carrier step, P = 64, shaped 16QAM with P = 16 at position 0 and shaped
# 16QAM at +2 and -2 GHz with the frequency residual checked, P = 64 at
# M = 0, pilots at the first and last symbol of a word and a channel reset
# under a lock. CI runs PILOT_CI_TESTS, a lock on a shaped link and a lock
# loss with a new lock, and test-long-pilot all fourteen.
PILOT_CI_TESTS ?= ps_pilot_rot pilot_seq_change
PILOT_TESTS    ?= pilot_no_pilots pilot_commit pilot_exchanged pilot_phase_noise \
                  pilot_phase_step pilot_p64 ps_pilot_p16 ps_pilot_fo_p2 ps_pilot_fo_m2 \
                  pilot_p64_m0 pilot_word_edges pilot_reset
PILOT_TARGETS  := $(addprefix pilot-,$(PILOT_CI_TESTS) $(PILOT_TESTS))
.PHONY: test-long-pilot $(PILOT_TARGETS)

test-long-pilot: $(PILOT_TARGETS)

# After PILOT_CI_TESTS, because make expands a rule's prerequisites where it reads the rule
test-long: $(addprefix long-,$(LONG_TESTS)) $(addprefix pilot-,$(PILOT_CI_TESTS))

# Scenario runs of both groups. The group (long or pilot) is the target's
# prefix, and a passed scenario's vectors, about 70 MB each, are deleted with
# its result.
SCENARIO_GROUP = $(firstword $(subst -, ,$@))
SCENARIO_NAME  = $(patsubst $(SCENARIO_GROUP)-%,%,$@)

$(LONG_TARGETS) $(PILOT_TARGETS): test-top
	@BMJ_TB_REUSE=1 BMJ_TB_COVERAGE=$(TOP_COVERAGE) BMJ_CHECK_DIRS=$(BUILD)/top/small/$(SCENARIO_NAME) \
	  $(CHECK) top-$(SCENARIO_NAME) bash dv/tb/run.sh $(BUILD)/top $(SCENARIO_GROUP) $(SCENARIO_NAME) && rm -rf $(BUILD)/top/scenarios/$(SCENARIO_NAME) || true

# Outside CI: the estimator's 200 trials in each build, its accuracy corners
# and sweep time in the large build, and one small-build case with a narrower
# engine (ENGINE_LANES). The runs in the second simulator (test-sim2 in CI,
# test-long-sim2 and test-large outside it) are in the tool include.
EST_ENGINE_LANES ?= 16

.PHONY: test-est-lanes test-est-level test-front-level test-front-seeds test-mimo-reduced test-pilot-long

trials:
	@BMJ_CHECK_DIRS=$(BUILD)/trials $(CHECK) est-trials bash dv/unit/est/trials.sh $(BUILD)/trials both || true

test-est-large:
	@BMJ_CHECK_DIRS=$(BUILD)/unit/est $(CHECK) unit-est-large bash dv/unit/est/run.sh $(BUILD)/unit/est large || true

test-est-lanes:
	@BMJ_CHECK_DIRS=$(BUILD)/unit/est $(CHECK) unit-est-lanes bash dv/unit/est/run.sh $(BUILD)/unit/est lanes \
	  $(EST_ENGINE_LANES) || true

# Input level below nominal, outside CI
test-est-level:
	@BMJ_CHECK_DIRS=$(BUILD)/unit/est $(CHECK) unit-est-level bash dv/unit/est/run.sh $(BUILD)/unit/est level || true

test-front-level:
	@BMJ_CHECK_DIRS=$(BUILD)/unit/front $(CHECK) unit-front-level env FRONT_PARTS=ted_level \
	  bash dv/unit/front/run.sh $(BUILD)/unit/front || true

# The ADC interface's phases A and B on seeds 1 to 10, outside CI
test-front-seeds:
	@BMJ_CHECK_DIRS=$(BUILD)/unit/front $(CHECK) unit-front-seeds env FRONT_PARTS=adc_seeds \
	  bash dv/unit/front/run.sh $(BUILD)/unit/front || true

# The equalizer at one and two gradient symbols, outside CI
test-mimo-reduced:
	@BMJ_CHECK_DIRS=$(BUILD)/unit/mimo-reduced $(CHECK) unit-mimo-reduced bash dv/unit/mimo/run.sh \
	  $(BUILD)/unit/mimo-reduced reduced || true

# The pilot unit at every shift and at the longer dwells, outside CI
test-pilot-long:
	@BMJ_CHECK_DIRS=$(BUILD)/unit/pilot-long $(CHECK) unit-pilot-long bash dv/unit/pilot/run.sh \
	  $(BUILD)/unit/pilot-long long || true

# The model's self-tests and the fiber link's step-halving check, outside CI
DBP_LINK_CASES ?= dbp_nl dbp_xi_step dbp_nl_large dbp_long dbp_long_large

.PHONY: test-model model-step-check model-scenarios

test-model:
	@$(CHECK) model-test python3 dv/model/test_model.py || true

model-step-check:
	@$(CHECK) model-step-check python3 dv/model/gen.py --step-check \
	  $(patsubst %,dv/tests/cases/%.json,$(DBP_LINK_CASES)) || true

# Scenario folders with the model's SNRs, gains and generation times
model-scenarios:
	@$(CHECK) model-scenarios python3 dv/model/gen.py --out $(BUILD)/model \
	  $(patsubst %,dv/tests/cases/%.json,$(DBP_LINK_CASES)) || true

# ----------------------------------------------------------------------------
# Formal proofs and coverage
# ----------------------------------------------------------------------------
formal:
	@BMJ_CHECK_DIRS=$(BUILD)/formal $(CHECK) formal bash dv/formal/run.sh $(BUILD)/formal || true

# Coverage is taken from the unit and top-level runs of the same build folder
coverage: coverage-lines cover-points

coverage-lines: test-units
	@BMJ_COVERAGE_REUSE=1 BMJ_CHECK_DIRS=$(BUILD)/coverage \
	  $(CHECK) coverage bash dv/coverage/run.sh $(BUILD)/coverage || true

cover-points: test-top test-long
	@$(CHECK) cover-points python3 dv/coverage/cover_points.py --build small \
	  --merged $(BUILD)/coverage/top.dat $(TOP_COVERAGE) || true

# ----------------------------------------------------------------------------
# Elaboration, synthesis and layout (commands in the tool include)
# ----------------------------------------------------------------------------
elab: elab-small elab-large

# The runner takes the clean result of each unit test from the record of the
# unit check that ran it in this build folder, so the unit checks of the
# joined units run first, in CI and alone. A missing, failed or stale record
# fails the mutants of that test. Under make -j the runner takes a slot of
# make's job server for every test beyond its first.
MUTANT_UNITS := $(addprefix unit-,$(shell cat dv/mutants/joined.txt))

mutants: $(MUTANT_UNITS)
	@BMJ_CHECK_DIRS=$(BUILD)/mutants $(CHECK) mutants python3 dv/mutants/run_mutants.py \
	  --build $(BUILD)/mutants --jobs $(CI_JOBS) --unit-records $(RECORDS) || true

# Deliberate test bugs of dv/mutants/plants.tsv, run outside CI against the
# unit checks that should catch them, whose records stand for the clean runs
PLANT_UNITS := $(addprefix unit-,$(shell awk -F'\t' 'NR > 1 {print $$2}' dv/mutants/plants.tsv | sort -u))

plants: $(PLANT_UNITS)
	@BMJ_CHECK_DIRS=$(BUILD)/plants $(CHECK) plants python3 dv/mutants/run_plants.py \
	  --build $(BUILD)/plants --jobs $(CI_JOBS) --unit-records $(RECORDS) || true

clean:
	rm -rf $(BUILD)
