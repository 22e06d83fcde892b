# ============================================================================
# tests.mk
# Make targets of the top-level testbench
# ============================================================================

TB_BUILD_DIR      ?= build/tb
BUILD             ?= build
TB_LARGE_COVERAGE ?= $(TB_BUILD_DIR)/coverage-large

.PHONY: tb-test tb-test-large tb-test-long

# Small build, the CI set
tb-test:
	bash dv/tb/run.sh $(TB_BUILD_DIR) small

# Every large-build test but the sweeps. Every large-build target records
# cover points, so each compiles the same C++ and the compiler cache serves
# all but the first.
tb-test-large:
	BMJ_TB_COVERAGE=$(abspath $(TB_LARGE_COVERAGE)) bash dv/tb/run.sh $(TB_BUILD_DIR) large

# Model scenarios scored for SNR, several minutes each
tb-test-long:
	bash dv/tb/run.sh $(TB_BUILD_DIR) long

# Pilot-aided carrier recovery scenarios scored against the model, outside CI
# (3,600 to 8,000 words each)
.PHONY: tb-test-pilot

tb-test-pilot:
	bash dv/tb/run.sh $(TB_BUILD_DIR) pilot

# Every loop gain at its reset value, lock times against the interface
# specification, outside CI (32,768 words, about a quarter of an hour)
.PHONY: tb-test-loops

tb-test-loops:
	bash dv/tb/run.sh $(TB_BUILD_DIR) loops

# Sweeps to their result under traffic, outside CI. Each small-build sweep
# takes about 102,000 clocks, so a run takes tens of minutes
TB_SWEEP_COVERAGE ?= $(TB_BUILD_DIR)/coverage-sweep

.PHONY: tb-test-sweep tb-test-sweep-large tb-cover-sweep

tb-test-sweep:
	BMJ_TB_COVERAGE=$(abspath $(TB_SWEEP_COVERAGE)) bash dv/tb/run.sh $(TB_BUILD_DIR) sweep

# Large build, one sweep and then one per channel with the grant order over
# four channels. A large-build sweep takes about 243,000 clocks.
TB_SWEEP_LARGE_TESTS ?= sweep_large sweep_all_large

tb-test-sweep-large:
	BMJ_TB_COVERAGE=$(abspath $(TB_LARGE_COVERAGE)) bash dv/tb/run.sh $(TB_BUILD_DIR) large_sweep \
	  $(TB_SWEEP_LARGE_TESTS)

# Every cover point, the sweep bins included, over the CI data and the sweeps
tb-cover-sweep:
	python3 dv/coverage/cover_points.py --build small --sweeps \
	  $(BUILD)/coverage/top $(TB_SWEEP_COVERAGE)

.PHONY: tb-cover-pilot

# Every cover point but the sweep bins, the pilot bins included, over the
# data that make test-top, test-long and test-long-pilot write
tb-cover-pilot:
	python3 dv/coverage/cover_points.py --build small --pilot $(BUILD)/coverage/top

.PHONY: tb-cover-large

# Large build in Verilator, with the cover bins that only it reaches (block
# phases 1 to 3 and held COMMITs)
tb-cover-large:
	BMJ_TB_COVERAGE=$(abspath $(TB_LARGE_COVERAGE)) bash dv/tb/run.sh $(TB_BUILD_DIR) large \
	  latency_large random_large
	python3 dv/coverage/cover_points.py --build large --large-only $(TB_LARGE_COVERAGE)
