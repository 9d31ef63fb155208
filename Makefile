# =============================================================================
# Makefile : build and check targets of Riffle-RDC
# =============================================================================

SHELL          := /bin/bash
.SHELLFLAGS    := -o pipefail -c
BUILD          ?= build
JOBS           ?= $(shell nproc)
FLOW_JOBS      ?= 4
export TMPDIR  := /tmp

RTL_F          := rtl/rfl_rdc.f
MODELS_F       := dv/models/models.f
LINT_TOP       := dv/lint/rfl_lint_top.sv

# Parameter builds as LANES_TAPS_DEPTH
BUILDS         := 8_12_32 4_12_32 8_8_32 8_16_32 8_12_16 8_12_64

VERILATOR      ?= verilator

build_params    = -GLANES=$(word 1,$(subst _, ,$(1))) -GTAPS=$(word 2,$(subst _, ,$(1))) \
                  -GDEPTH=$(word 3,$(subst _, ,$(1)))

.PHONY: all ci lint lint-verilator lint-slang elab test formal clean

all: ci

# The mutants come last: their baselines rerun tests that must pass first,
# and they take the longest
ci: lint test elab formal coverage mutants

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(MODELS_F) --top-module rfl_rdc
	$(foreach b,$(BUILDS),$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(MODELS_F) $(LINT_TOP) \
	  --top-module rfl_lint_top $(call build_params,$(b)) &&) true

lint-slang:
	$(foreach b,$(BUILDS),slang -q --error-limit=20 -Werror -f $(RTL_F) -f $(MODELS_F) $(LINT_TOP) \
	  --top rfl_lint_top $(subst -G,-G ,$(call build_params,$(b))) &&) true

# =============================================================================
# Elaboration: no latch but the clock gate's, no loop, no undriven or
# multiply driven net
# =============================================================================

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# =============================================================================
# Tests
# =============================================================================

TESTS :=

-include dv/py/py.mk
-include $(wildcard dv/unit/*/unit.mk)
-include dv/tests.mk
-include dv/targets.mk
-include dv/formal/outbuf/formal.mk
-include dv/coverage/coverage.mk
-include dv/mutants/mutants.mk

# C register header against the register package
TESTS += test-header

.PHONY: test-header
test-header:
	python3 dv/sw/check_header.py

# Main-path cases on every parameter build other than the default, and the
# acquisition cases on the 4-lane build as well
PARAM_BUILDS := $(filter-out 8_12_32,$(BUILDS))
PARAM_CASES  := main_4k main_32k split
NARROW_CASES := no_desc rst_chan offset_plus offset_minus ta events_ta

TESTS += test-builds

.PHONY: test-builds
test-builds:
	$(foreach b,$(PARAM_BUILDS),$(MAKE) --no-print-directory test-top \
	  LANES=$(word 1,$(subst _, ,$(b))) TAPS=$(word 2,$(subst _, ,$(b))) \
	  DEPTH=$(word 3,$(subst _, ,$(b))) \
	  TB_ONLY="$(PARAM_CASES) $(if $(filter 4_%,$(b)),$(NARROW_CASES))" &&) true

# A target that fails only on cases marked xfail passes and prints an XFAIL
# line per case. An XPASS fails its target, so a fixed case gets promoted.
test:
	@mkdir -p $(BUILD)/logs && rm -f $(BUILD)/logs/*.log
	@pass=0; fail=0; xfail=0; \
	for t in $(TESTS); do \
	  log=$(BUILD)/logs/$$t.log; \
	  if $(MAKE) --no-print-directory $$t 2>&1 | tee $$log; then \
	    if grep -q "^XFAIL $$t\b" $$log; then echo "XFAIL $$t"; else pass=$$((pass+1)); echo "PASS $$t"; fi; \
	  else fail=$$((fail+1)); echo "FAIL $$t"; fi; \
	  xfail=$$((xfail + $$(grep -c '^XFAIL' $$log))); \
	done; \
	echo "expected failures:"; grep -h '^XFAIL' $(BUILD)/logs/*.log | sed 's/^/  /'; \
	echo "$$pass passed, $$fail failed, $$xfail expected failures"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# =============================================================================
# Synthesis and slow-corner timing (outside CI)
# =============================================================================

SYNTH_DIR     := $(abspath $(BUILD))/synth
SYNTH_RESULTS := $(SYNTH_DIR)/results/asap7/rfl_rdc/base
SYNTH_REPORTS := $(SYNTH_DIR)/reports/asap7/rfl_rdc/base

# Registers closing a one-clock recursion, as label and pin pattern
RECURSIONS    := nco u_timing/u_nco/*/D \
                 loop-filter u_timing/u_loop/*/D \
                 acs {u_sova/g_engine\[0\].u_engine/u_acs/*/D} \
                 lms u_equalizer/tap_acc_q*/D \
                 buffer-pointers u_outbuf/u_data/ram_*_ptr_q*/D

.PHONY: synth
synth:
	mkdir -p $(SYNTH_DIR)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(SYNTH_DIR) NUM_CORES=$(FLOW_JOBS) SYNTH_HIERARCHICAL=1 synth
	awk -f syn/cells.awk $(SYNTH_REPORTS)/synth_stat.txt | tee $(SYNTH_DIR)/cells.txt
	grep -q '^  u_sova ' $(SYNTH_DIR)/cells.txt
	PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 RFL_SYNTH_RESULTS=$(SYNTH_RESULTS) \
	  RFL_RECURSIONS='$(RECURSIONS)' sta -no_init -exit syn/sta.tcl | \
	  grep -v 'Warning 1212\|Warning 1111' | tee $(SYNTH_DIR)/sta.log
	grep -q '^clock gate hold  BC' $(SYNTH_DIR)/sta.log
	grep -q '^crossing pclk to clk' $(SYNTH_DIR)/sta.log
	! grep -q '^FAIL' $(SYNTH_DIR)/sta.log

# =============================================================================
# Layout, one unit at a time (outside CI)
# =============================================================================

# The equalizer and the timing unit need more memory for layout than the
# build machine has. The equalizer is laid out in its four-lane build and the
# timing unit by its submodules.
PNR_UNITS     := rfl_frontend rfl_framer rfl_outbuf rfl_regs rfl_sequencer \
                 rfl_sova_engine rfl_sova_dispatch rfl_sova_collect rfl_sova_side_fifo \
                 rfl_tim_zps rfl_tim_subfilt rfl_tim_horner rfl_tim_nco rfl_tim_pd \
                 rfl_tim_loop rfl_equalizer_4lanes
UNIT          ?= rfl_frontend
PNR_DIR       := $(abspath $(BUILD))/pnr
PNR_FLOW       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                 RFL_UNIT=$(UNIT) WORK_HOME=$(PNR_DIR) NUM_CORES=$(FLOW_JOBS)

.PHONY: pnr
pnr:
	@echo ' $(PNR_UNITS) ' | grep -q ' $(UNIT) ' || \
	  { echo "UNIT must be one of: $(PNR_UNITS)"; exit 1; }
	mkdir -p $(PNR_DIR)
	$(PNR_FLOW) finish
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=7_check
	! grep -q '^FAIL' $(PNR_DIR)/logs/asap7/$(UNIT)/base/7_check.log
	grep -q '^layout checks passed' $(PNR_DIR)/logs/asap7/$(UNIT)/base/7_check.log

# =============================================================================
# Gate-level runs of the synthesized netlist (outside CI)
# =============================================================================

.PHONY: gls-reset gls-test
include syn/gls.mk

# =============================================================================
# Formal
# =============================================================================

formal: formal-outbuf

clean:
	rm -rf $(BUILD)
