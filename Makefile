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

# The targets of make ci share one pool of JOBS slots for every independent
# target, case and mutant, unless -j is given. Other targets run serially.
# make ci keeps going past a failing target, so that every target reports.
PARALLEL_GOALS := all ci lint lint-% elab test test-% unit-% tb-% formal formal-% coverage mutants

ifeq ($(MAKELEVEL),0)
ifeq ($(filter -j%,$(MAKEFLAGS))$(filter-out $(PARALLEL_GOALS),$(MAKECMDGOALS)),)
MAKEFLAGS      += -j$(JOBS) -Otarget --no-print-directory
endif
ifeq ($(filter-out all ci,$(MAKECMDGOALS)),)
MAKEFLAGS      += -k
endif
endif

build_params    = -GLANES=$(word 1,$(subst _, ,$(1))) -GTAPS=$(word 2,$(subst _, ,$(1))) \
                  -GDEPTH=$(word 3,$(subst _, ,$(1)))

.PHONY: all ci lint lint-verilator lint-slang lint-format format elab test formal clean

all: ci

# All six run at once. The proofs start first because each is one long
# process with a time-out, then the longest targets. make coverage reads the
# case runs of make test.
ci: formal mutants test coverage lint elab

# =============================================================================
# Lint
# =============================================================================

lint: lint-verilator lint-slang lint-format

lint-verilator: lint-verilator-top $(addprefix lint-verilator-,$(BUILDS))

lint-slang: $(addprefix lint-slang-,$(BUILDS))

.PHONY: lint-verilator-top $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-top:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(MODELS_F) --top-module rfl_rdc

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(MODELS_F) $(LINT_TOP) \
	  --top-module rfl_lint_top $(call build_params,$*)

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	slang -q --error-limit=20 -Werror -f $(RTL_F) -f $(MODELS_F) $(LINT_TOP) \
	  --top rfl_lint_top $(subst -G,-G ,$(call build_params,$*))

# Every shipped SystemVerilog file must come out of Verible unchanged. Hand
# aligned columns sit between verilog_format: off and on comments.
FORMAT        ?= verible-verilog-format
FORMAT_FILES  := $(sort $(wildcard rtl/*.sv dv/*/*.sv dv/*/*.svh dv/*/*/*.sv dv/*/*/*.svh))

lint-format:
	@command -v $(FORMAT) > /dev/null || { echo "lint-format: $(FORMAT) not found"; exit 1; }
	@mkdir -p $(BUILD)/format
	@differ=0; \
	for f in $(FORMAT_FILES); do \
	  out=$(BUILD)/format/$$(echo $$f | tr / _); \
	  if ! $(FORMAT) $$f > $$out 2> $$out.err; then \
	    echo "lint-format: $$f does not format"; cat $$out.err; differ=1; \
	  elif ! cmp -s $$f $$out; then \
	    echo "lint-format: $$f differs in $$(diff $$f $$out | grep -c '^>') lines"; differ=1; \
	  fi; \
	done; \
	[ $$differ -eq 0 ] && echo "lint-format: $(words $(FORMAT_FILES)) files in format"

format:
	$(FORMAT) --inplace $(FORMAT_FILES)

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
-include dv/lock_sweep.mk
-include dv/maxrun.mk
-include dv/ber_loss.mk
-include dv/formal/outbuf/formal.mk
-include dv/coverage/coverage.mk
-include dv/mutants/mutants.mk

# C register header against the register package
TESTS += test-header

.PHONY: test-header
test-header:
	python3 dv/sw/check_header.py

# Main-path cases on every parameter build other than the default, and the
# acquisition and held-buffer cases on the 4-lane build as well
PARAM_BUILDS := $(filter-out 8_12_32,$(BUILDS))
PARAM_CASES  := main_4k main_32k split
NARROW_CASES := no_desc rst_chan offset_plus offset_minus ta events_ta \
                ends_held ends_held_timeout rst_format

TESTS += test-builds

.PHONY: test-builds $(addprefix test-build-,$(PARAM_BUILDS))
test-builds: $(addprefix test-build-,$(PARAM_BUILDS))

$(addprefix test-build-,$(PARAM_BUILDS)): test-build-%:
	@$(MAKE) --no-print-directory test-top LANES=$(word 1,$(subst _, ,$*)) \
	  TAPS=$(word 2,$(subst _, ,$*)) DEPTH=$(word 3,$(subst _, ,$*)) \
	  TB_ONLY="$(PARAM_CASES) $(if $(filter 4_%,$*),$(NARROW_CASES))"

# Each test target runs once into its log, and its exit status is kept for
# the summary. The testbench builds come first, one make for each, because
# several targets run cases on the same build.
LOG_DIR := $(BUILD)/logs

run-%:
	@mkdir -p $(LOG_DIR)
	@$(MAKE) --no-print-directory $* > $(LOG_DIR)/$*.log 2>&1; echo $$? > $(LOG_DIR)/$*.rc

tb-bin-%:
	-@$(MAKE) --no-print-directory tb-build LANES=$(word 1,$(subst _, ,$*)) \
	  TAPS=$(word 2,$(subst _, ,$*)) DEPTH=$(word 3,$(subst _, ,$*))

run-test-top: tb-bin-$(LANES)_$(TAPS)_$(DEPTH)
run-test-targets: $(foreach l,$(sort $(call tgt_lanes,short)),tb-bin-$(l)_$(TAPS)_$(DEPTH))
run-test-builds: $(addprefix tb-bin-,$(PARAM_BUILDS))

# The longest targets start first, and the summary keeps the order of TESTS.
# A target that fails only on cases marked xfail passes and prints an XFAIL
# line per case. An XPASS fails its target, so a fixed case gets promoted.
TESTS_FIRST := test-targets test-top unit-sova-ref test-builds unit-sova

test: $(addprefix run-,$(filter $(TESTS),$(TESTS_FIRST)) $(TESTS))
	@pass=0; fail=0; xfail=0; \
	for t in $(TESTS); do \
	  log=$(LOG_DIR)/$$t.log; \
	  cat $$log; \
	  if [ "$$(cat $(LOG_DIR)/$$t.rc)" = 0 ]; then \
	    if grep -q "^XFAIL $$t\b" $$log; then echo "XFAIL $$t"; else pass=$$((pass+1)); echo "PASS $$t"; fi; \
	  else fail=$$((fail+1)); echo "FAIL $$t"; fi; \
	  xfail=$$((xfail + $$(grep -c '^XFAIL' $$log))); \
	done; \
	echo "expected failures:"; grep -h '^XFAIL' $(addprefix $(LOG_DIR)/,$(addsuffix .log,$(TESTS))) | sed 's/^/  /'; \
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
                 lms u_equalizer/u_lms/tap_acc_q*/D \
                 buffer-pointers u_outbuf/u_data/ram_*_ptr_q*/D

.PHONY: synth
synth:
	mkdir -p $(SYNTH_DIR)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(SYNTH_DIR) NUM_CORES=$(FLOW_JOBS) SYNTH_HIERARCHICAL=1 synth
	awk -f syn/cells.awk $(SYNTH_REPORTS)/synth_stat.txt | tee $(SYNTH_DIR)/cells.txt
	grep -q '^  u_sova ' $(SYNTH_DIR)/cells.txt
	! grep -q 'missing from the netlist' $(SYNTH_DIR)/cells.txt
	PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 RFL_SYNTH_RESULTS=$(SYNTH_RESULTS) \
	  RFL_RECURSIONS='$(RECURSIONS)' RFL_PNR_UNITS='$(PNR_UNITS)' sta -no_init -exit syn/sta.tcl | \
	  grep -v 'Warning 1212\|Warning 1111' | tee $(SYNTH_DIR)/sta.log
	grep -q '^worst slack per unit, BC' $(SYNTH_DIR)/sta.log
	grep -q '^clock gate hold  BC' $(SYNTH_DIR)/sta.log
	grep -q '^crossing pclk to clk' $(SYNTH_DIR)/sta.log
	grep -q '^reset channel removal  BC' $(SYNTH_DIR)/sta.log
	grep -q '^reset APB     release  BC' $(SYNTH_DIR)/sta.log
	! grep -q '^FAIL' $(SYNTH_DIR)/sta.log

# =============================================================================
# Layout, one unit at a time (outside CI)
# =============================================================================

# The equalizer and the timing unit need more memory for layout than the
# build machine has, so both are laid out by their submodules. The four-lane
# equalizer shell stays as well.
PNR_UNITS     := rfl_frontend rfl_framer rfl_outbuf rfl_regs rfl_sequencer \
                 rfl_sova_engine rfl_sova_dispatch rfl_sova_collect rfl_sova_side_fifo \
                 rfl_tim_zps rfl_tim_lsq rfl_tim_snr rfl_tim_subfilt rfl_tim_horner \
                 rfl_tim_nco rfl_tim_repack rfl_tim_pd rfl_tim_pattern rfl_tim_norm \
                 rfl_tim_loop rfl_tim_lock rfl_equalizer_4lanes \
                 rfl_eq_window rfl_eq_fir_lane rfl_eq_slicer rfl_eq_lms rfl_eq_trim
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

.PHONY: gls-reset gls-test gls-top
include syn/gls.mk

# =============================================================================
# Formal
# =============================================================================

formal: formal-outbuf

clean:
	rm -rf $(BUILD)
