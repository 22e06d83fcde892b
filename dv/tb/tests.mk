# ============================================================================
# tests.mk
# Make targets of the top-level testbench
# ============================================================================

TB_BUILD_DIR ?= build/tb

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
