# ============================================================================
# gls.mk
# Netlist simulation in Poppy
# ============================================================================
# Included from tools.mk after synth.mk, whose libraries it uses. Outside CI.
# GLS_THREADS caps the threads of synthesis and simulation (2 by default).
# Netlists are kept in GLS_CACHE under a digest of their sources.

GLS_BUILD       ?= $(BUILD)/gls
export GLS_CACHE ?= $(abspath $(GLS_BUILD))/netlists
GLS_UNITS       ?= $(shell awk '!/^\#/ && NF && $$0 !~ /: *skip /{print $$1}' tools/gls_units.txt)
# The estimator's whole sequence takes some three hours on its netlist, and
# GLS_EST_MODE=trials cuts it to GLS_EST_CASES sweeps (tools/gls_tb.sh).
GLS_TESTBENCHES ?= regs fec cd ram est adc ted foe farrow dbp pilot
GLS_TOP_TESTS   ?= latency
# The largest set that one shared host has run, which peaked at 14.6 GB. The
# FFTs stay RTL (tools/README.rst, netlist simulation).
GLS_TOP_MODULES ?= bmj_apb_regs bmj_cd_coef bmj_fec_framer bmj_os_framer bmj_os_discard bmj_est \
                   bmj_ted bmj_foe bmj_adc_if bmj_cd_mult bmj_farrow

# Routed netlists of make pnr, each in place of the synthesized netlist of
# the same parameters. The register testbench runs at its own latency, which
# no layout has, so the register block gets the reset check alone.
GLS_ROUTED_DIR   ?= $(SYN_BUILD)/pnr
GLS_ROUTED_UNITS ?= regs cd_coef fec_framer
GLS_ROUTED_TBS   ?= fec cd

# Deliberate test bugs of dv/mutants/reset_plants.tsv, each a copy of a unit
# with one control register's reset taken off (tools/gls_planted.sh)
GLS_PLANTS ?= $(shell awk -F'\t' 'NR > 1 {print $$1}' dv/mutants/reset_plants.tsv | sort -u)

.PHONY: gls gls-units gls-tb gls-top gls-routed gls-planted

gls: gls-units gls-tb gls-top

# ----------------------------------------------------------------------------
# Reset from unknown state, every unit at its synthesis size
# ----------------------------------------------------------------------------
gls-units:
	@mkdir -p $(GLS_BUILD)
	@missing=$$(awk 'NR == FNR {if (!/^#/ && NF) row[$$1] = 1; next} \
	  !/^#/ && NF && !($$1 in row) {print $$1}' tools/gls_units.txt syn/units.txt); \
	if [ -n "$$missing" ]; then echo "no row in tools/gls_units.txt for: $$missing"; exit 1; fi
	@awk '!/^#/ && / : *skip /{sub(/ +: *skip /, ": "); print "not checked: " $$0}' tools/gls_units.txt
	@status=0; \
	for unit in $(GLS_UNITS); do \
	  $(CHECK) gls-reset-$$unit tools/gls_unit.sh $$unit $(GLS_BUILD)/unit || status=1; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Reset check against copies with a planted missing reset
# ----------------------------------------------------------------------------
gls-planted:
	@mkdir -p $(GLS_BUILD)/planted
	@$(CHECK) gls-planted tools/gls_planted.sh $(GLS_BUILD)/planted $(GLS_PLANTS)

# ----------------------------------------------------------------------------
# Unit testbenches with their units as netlists
# ----------------------------------------------------------------------------
# The FFT testbench places 20 transforms at 8 parameter sets, six of them
# of 1.68 million cells each (make synth), which no shared host holds. The whole MIMO and phase search
# have not been synthesized (make synth), and the MIMO testbench reads the
# taps inside the unit. Each can still be named in GLS_TESTBENCHES.
gls-tb:
	@mkdir -p $(GLS_BUILD)
	@echo "not run: fft, 20 transforms, six of them of 1.68 million cells each"
	@echo "not run: mimo, no netlist of the whole unit, and the testbench reads u_taps.taps_q"
	@echo "not run: bps, no netlist of the whole unit"
	@status=0; \
	for bench in $(GLS_TESTBENCHES); do \
	  $(CHECK) gls-tb-$$bench tools/gls_tb.sh $$bench $(GLS_BUILD)/tb || status=1; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Small-build top-level tests with unit netlists in place
# ----------------------------------------------------------------------------
gls-top:
	@mkdir -p $(GLS_BUILD)
	@GLS_TOP_MODULES="$(GLS_TOP_MODULES)" \
	  $(CHECK) gls-top tools/gls_top.sh $(GLS_BUILD)/top $(GLS_TOP_TESTS)

# ----------------------------------------------------------------------------
# Routed netlists of make pnr
# ----------------------------------------------------------------------------
gls-routed:
	@mkdir -p $(GLS_BUILD)/routed
	@for unit in $(GLS_ROUTED_UNITS); do \
	  read -r _ top _ params < <(awk -v u="$$unit" '$$1 == u' syn/units.txt); \
	  echo "$$top $$(printf '%s\n' $$params | sort | xargs) : $(abspath $(GLS_ROUTED_DIR))/$$unit/flow/results/asap7/$$top/base/6_final.v"; \
	done >$(GLS_BUILD)/routed/netlists.txt
	@status=0; \
	for unit in $(GLS_ROUTED_UNITS); do \
	  GLS_ROUTED=$(abspath $(GLS_BUILD))/routed/netlists.txt \
	    $(CHECK) gls-routed-reset-$$unit tools/gls_unit.sh $$unit $(GLS_BUILD)/routed/unit || status=1; \
	done; \
	for bench in $(GLS_ROUTED_TBS); do \
	  GLS_ROUTED=$(abspath $(GLS_BUILD))/routed/netlists.txt \
	    $(CHECK) gls-routed-tb-$$bench tools/gls_tb.sh $$bench $(GLS_BUILD)/routed/tb || status=1; \
	done; \
	exit $$status
