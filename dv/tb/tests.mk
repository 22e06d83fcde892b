# ============================================================================
# tests.mk
# Make targets of the top-level testbench
# ============================================================================

TB_BUILD_DIR ?= build/tb
BUILD        ?= build

.PHONY: tb-test tb-test-large tb-test-long

# Small build, the CI set
tb-test:
	bash dv/tb/run.sh $(TB_BUILD_DIR) small

# Large build latency run
tb-test-large:
	bash dv/tb/run.sh $(TB_BUILD_DIR) large

# Model scenarios scored for SNR, several minutes each
tb-test-long:
	bash dv/tb/run.sh $(TB_BUILD_DIR) long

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

# Large build, one sweep per channel and the grant order over four channels
tb-test-sweep-large:
	bash dv/tb/run.sh $(TB_BUILD_DIR) large_sweep

# Every cover point, the sweep bins included, over the CI data and the sweeps
tb-cover-sweep:
	python3 dv/coverage/cover_points.py --build small --sweeps \
	  $(BUILD)/coverage/top $(TB_SWEEP_COVERAGE)

# Large build in Verilator, with the cover bins that only it reaches (block
# phases 1 to 3 and held COMMITs)
TB_LARGE_COVERAGE ?= $(TB_BUILD_DIR)/coverage-large

.PHONY: tb-cover-large

tb-cover-large:
	BMJ_TB_COVERAGE=$(abspath $(TB_LARGE_COVERAGE)) bash dv/tb/run.sh $(TB_BUILD_DIR) large \
	  latency_large random_large
	python3 dv/coverage/cover_points.py --build large --large-only $(TB_LARGE_COVERAGE)
