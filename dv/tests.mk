# =============================================================================
# tests.mk : top-level testbench build and case runner
# =============================================================================

LANES ?= 8
TAPS  ?= 12
DEPTH ?= 32

TB_VERILATOR ?= verilator
TB_PYTHON    ?= python3
TB_WAVEGEN   ?= $(TB_PYTHON) dv/py/wavegen.py
TB_RTL_F     ?= rtl/rfl_rdc.f
TB_MODELS_F  ?= dv/models/models.f
TB_CASES     ?= dv/tests/cases/top.cases
TB_ONLY      ?=

BUILD  ?= build
TB_DIR ?= $(BUILD)/tb/p$(LANES)_t$(TAPS)_d$(DEPTH)
TB_BIN := $(TB_DIR)/obj/rfl_tb

TB_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f rtl/*.sv rtl/*.f dv/models/*)

# Class code draws many false UNUSED and UNDRIVEN warnings. The RTL is linted
# with -Wall by its own target.
TB_VFLAGS := --binary --timing --assert --coverage-user \
             --x-initial unique --x-assign unique --timescale 1ps/1ps \
             -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
             --top-module rfl_tb_top -GLANES=$(LANES) -GTAPS=$(TAPS) -GDEPTH=$(DEPTH) \
             --build-jobs 2 -CFLAGS -O1

# Line and branch points as well, so that make coverage reads the case runs
# of make test rather than running the cases again
TB_LINE_COVERAGE ?= --coverage-line

TESTS += test-top

.PHONY: test-top tb-build

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_SOURCES)
	@mkdir -p $(TB_DIR)
	$(TB_VERILATOR) $(TB_VFLAGS) $(TB_LINE_COVERAGE) -f $(TB_RTL_F) -f $(TB_MODELS_F) -f dv/tb/tb.f \
	  --Mdir $(TB_DIR)/obj -o rfl_tb > $(TB_DIR)/build.log 2>&1 || \
	  { tail -40 $(TB_DIR)/build.log; exit 1; }

# Each case runs in three steps: plan the scenario, generate the waveform and
# the trained registers, then run and check. Cases run in parallel in the
# job slots of the calling make, or JOBS at a time under a serial make. A
# case marked xfail that fails is reported and does not fail the target. One
# that passes fails it, so that its mark gets removed.
TB_PARALLEL   = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))
TB_CASE_LIST := $(shell sed 's/\#.*//' $(TB_CASES) | awk 'NF { print $$1 }')
TB_RUN_CASES  = $(if $(strip $(TB_ONLY)),$(filter $(TB_ONLY),$(TB_CASE_LIST)),$(TB_CASE_LIST))

# Names of a case file, the most data bits first, so that the longest cases
# start first
case_order = $(shell sed 's/\#.*//' $(1) | awk 'NF { bits = 4096; count = 1; \
               for (i = 2; i <= NF; i++) { split($$i, pair, "="); \
                 if (pair[1] == "+sector_bits") bits = pair[2]; \
                 if (pair[1] == "+sectors" || pair[1] == "+reads") count = pair[2] } \
               print bits * count, $$1 }' | sort -k 1,1nr -s | awk '{ print $$2 }')

test-top: $(TB_BIN)
	@rm -rf $(TB_DIR)/cases $(TB_DIR)/results.txt; mkdir -p $(TB_DIR)/cases
	@$(MAKE) --no-print-directory $(TB_PARALLEL) $(addprefix tb-case-,$(filter $(TB_RUN_CASES),$(call case_order,$(TB_CASES))))
	@for c in $(TB_RUN_CASES); do cat $(TB_DIR)/cases/$$c/result; done > $(TB_DIR)/results.txt; \
	if grep -q '^FAIL' $(TB_DIR)/results.txt; then \
	  echo "test-top: failing cases, logs in $(TB_DIR)/cases"; exit 1; \
	fi; \
	if grep -q '^XPASS' $(TB_DIR)/results.txt; then \
	  echo "test-top: a case marked xfail passes, remove its mark"; exit 1; \
	fi; \
	if ! grep -q . $(TB_DIR)/results.txt; then echo "test-top: no case ran"; exit 1; fi

tb-case-%:
	@line=$$(grep -E '^$*[[:space:]]' $(TB_CASES) | head -n 1); \
	reason=$$(echo "$$line" | sed -n 's/^[^#]*#[[:space:]]*//p'); \
	read -r name seed expect args <<< "$${line%%#*}"; \
	dir=$(TB_DIR)/cases/$$name; rm -rf $$dir; mkdir -p $$dir; \
	if $(TB_BIN) +plan=$$dir/case.scn +seed=$$seed $$args > $$dir/plan.log 2>&1 && \
	   $(TB_WAVEGEN) $$dir/case.scn $$dir/case.wave $$dir/case.regs > $$dir/wavegen.log 2>&1 && \
	   $(TB_BIN) +run=$$dir/case +seed=$$seed $$args +verilator+rand+reset+2 \
	     +verilator+seed+$$seed +verilator+coverage+file+$$dir/coverage.dat \
	     > $$dir/run.log 2>&1 && grep -q '^TEST PASSED' $$dir/run.log; then \
	  result=PASS; \
	else \
	  result=FAIL; \
	fi; \
	if [ "$$expect" = xfail ]; then \
	  if [ $$result = FAIL ]; then result=XFAIL; else result=XPASS; fi; \
	fi; \
	printf '%-6s %-18s seed %-5s %s\n' $$result $$name $$seed "$$reason" | tee $$dir/result
