# =============================================================================
# Makefile : lint, test and elaboration of Riffle-RDC
# =============================================================================

SHELL          := /bin/bash
.SHELLFLAGS    := -o pipefail -c
BUILD          ?= build
JOBS           ?= $(shell nproc)
export TMPDIR  := /tmp

RTL_F          := rtl/rfl_rdc.f
MODELS_F       := dv/models/models.f
LINT_TOP       := dv/lint/rfl_lint_top.sv

# Parameter builds as LANES_TAPS_DEPTH
BUILDS         := 8_12_32 4_12_32 8_8_32 8_16_32 8_12_16 8_12_64

VERILATOR      ?= verilator
VFLAGS         := --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
                  -O2 -CFLAGS "-O1 -std=c++17" -j $(JOBS)
export VERILATOR VFLAGS RTL_F MODELS_F BUILD

build_params    = -GLANES=$(word 1,$(subst _, ,$(1))) -GTAPS=$(word 2,$(subst _, ,$(1))) \
                  -GDEPTH=$(word 3,$(subst _, ,$(1)))

.PHONY: all ci lint lint-verilator lint-slang elab test formal clean

all: ci

ci: lint test elab formal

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
-include dv/formal/outbuf/formal.mk
-include dv/coverage/coverage.mk
-include dv/mutants/mutants.mk

# Main-path cases on every parameter build other than the default
PARAM_BUILDS := $(filter-out 8_12_32,$(BUILDS))
PARAM_CASES  := main_4k main_32k split

TESTS += test-builds

.PHONY: test-builds
test-builds:
	$(foreach b,$(PARAM_BUILDS),$(MAKE) --no-print-directory test-top \
	  LANES=$(word 1,$(subst _, ,$(b))) TAPS=$(word 2,$(subst _, ,$(b))) \
	  DEPTH=$(word 3,$(subst _, ,$(b))) TB_ONLY="$(PARAM_CASES)" &&) true

test:
	@mkdir -p $(BUILD)
	@pass=0; fail=0; \
	for t in $(TESTS); do \
	  if $(MAKE) --no-print-directory $$t; then pass=$$((pass+1)); echo "PASS $$t"; \
	  else fail=$$((fail+1)); echo "FAIL $$t"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# =============================================================================
# Formal
# =============================================================================

formal: formal-outbuf

clean:
	rm -rf $(BUILD)
