# =============================================================================
# targets.mk : measured targets of the read channel
# =============================================================================

TGT_CASES ?= dv/tests/cases/targets.cases
TGT_DIR   := $(BUILD)/targets

# Case lines without comments, the reason after a case, and the names, lanes
# and checks of one set
tgt_lines  = grep -v '^[[:space:]]*\#' $(TGT_CASES) | sed 's/\#.*//' | awk 'NF && $$4 == "$(1)"'
tgt_reason = grep '^$(1)[[:space:]]' $(TGT_CASES) | sed -n 's/^[^\#]*\#[[:space:]]*//p'
tgt_names  = $(shell $(call tgt_lines,$(1)) | awk '$$5 != "-" {print $$1}')
tgt_checks = $(shell $(call tgt_lines,$(1)) | awk '$$5 == "-" {print $$1}')
tgt_lanes  = $(shell $(call tgt_lines,$(1)) | awk '$$5 != "-" {print $$5}' | sort -u)

TESTS += test-targets

.PHONY: test-targets test-targets-long tgt-run

test-targets:
	@$(MAKE) --no-print-directory tgt-run TGT_SET=short

test-targets-long:
	@$(MAKE) --no-print-directory tgt-run TGT_SET=long

# The simulations of a set run in parallel as the cases of make test-top
# do, then the checks that read their logs. An xfail case that fails is reported and does not fail the target.
tgt-run:
	@test -n "$(call tgt_names,$(TGT_SET))$(call tgt_checks,$(TGT_SET))" || \
	  { echo "$(TGT_SET): no case in $(TGT_CASES)"; exit 1; }
	@$(foreach l,$(call tgt_lanes,$(TGT_SET)),$(MAKE) --no-print-directory tb-build LANES=$(l) &&) true
	@rm -rf $(foreach n,$(call tgt_names,$(TGT_SET)) $(call tgt_checks,$(TGT_SET)),$(TGT_DIR)/$(n))
	@$(if $(call tgt_names,$(TGT_SET)),$(MAKE) --no-print-directory -k $(TB_PARALLEL) \
	  $(foreach n,$(filter $(call tgt_names,$(TGT_SET)),$(call case_order,$(TGT_CASES))),$(TGT_DIR)/$(n)/result) || true)
	@$(if $(call tgt_checks,$(TGT_SET)),$(MAKE) --no-print-directory -k \
	  $(foreach n,$(call tgt_checks,$(TGT_SET)),$(TGT_DIR)/$(n)/result) || true)
	@for n in $(call tgt_names,$(TGT_SET)) $(call tgt_checks,$(TGT_SET)); do \
	  if [ -f $(TGT_DIR)/$$n/result ]; then cat $(TGT_DIR)/$$n/result; \
	  else printf '%-6s %s\n' FAIL $$n; fi; \
	done | tee $(TGT_DIR)/$(TGT_SET).txt; \
	if grep -q '^FAIL' $(TGT_DIR)/$(TGT_SET).txt; then \
	  echo "test-targets $(TGT_SET): failing cases, logs in $(TGT_DIR)"; exit 1; fi; \
	if grep -q '^XPASS' $(TGT_DIR)/$(TGT_SET).txt; then \
	  echo "test-targets $(TGT_SET): a case marked xfail passes, remove its mark"; exit 1; fi

# One simulation: plan, waveform and trained registers, run and check
$(TGT_DIR)/%/result:
	@set -- $$($(call tgt_lines,$(TGT_SET)) | awk '$$1 == "$*"'); \
	name=$$1; seed=$$2; expect=$$3; lanes=$$5; shift 5; \
	bin=$(BUILD)/tb/p$${lanes}_t$(TAPS)_d$(DEPTH)/obj/rfl_tb; dir=$(@D); \
	args=$$(for a in "$$@"; do [ "$$a" = +dump ] && a=+dump=$$dir/case.dump; printf '%s ' "$$a"; done); \
	set -- $$args; mkdir -p $$dir; \
	if $$bin +plan=$$dir/case.scn +seed=$$seed "$$@" > $$dir/plan.log 2>&1 && \
	   $(TB_WAVEGEN) $$dir/case.scn $$dir/case.wave $$dir/case.regs > $$dir/wavegen.log 2>&1 && \
	   $$bin +run=$$dir/case +seed=$$seed "$$@" +verilator+rand+reset+2 +verilator+seed+$$seed \
	     +verilator+coverage+file+$$dir/coverage.dat > $$dir/run.log 2>&1 && \
	   grep -q '^TEST PASSED' $$dir/run.log; then result=PASS; else result=FAIL; fi; \
	if [ "$$expect" = xfail ]; then \
	  if [ $$result = FAIL ]; then result=XFAIL; else result=XPASS; fi; \
	fi; \
	summary=$$(grep -h 'TIMING\|bits checked\|GAIN step [0-9-]\|GAIN step settled\|GAIN ramp [0-9-]' $$dir/run.log | sed 's/^[0-9]* INFO  //' | paste -sd ';'); \
	[ $$result = XFAIL ] && summary="$$($(call tgt_reason,$*))"; \
	printf '%-6s %-16s seed %-6s %s\n' $$result $$name $$seed "$$summary" > $@

# Checks that read the simulations named in their line: the BER against the
# model replaying their waveforms JOBS at a time, the LLR magnitudes against
# the written bits, and the preamble gain over the initial sampling phase
TGT_CHECK_ber       = ber_check.py --jobs $(JOBS)
TGT_CHECK_llr       = llr_check.py
TGT_CHECK_agc_phase = agc_phase_check.py

$(TGT_DIR)/ber/result $(TGT_DIR)/llr/result $(TGT_DIR)/agc_phase/result: $(TGT_DIR)/%/result:
	@set -- $$($(call tgt_lines,$(TGT_SET)) | awk '$$1 == "$*"'); \
	expect=$$3; shift 5; mkdir -p $(@D); \
	cases=; for c in "$$@"; do cases="$$cases $(abspath $(TGT_DIR))/$$c"; done; \
	if (cd dv/py && $(TB_PYTHON) $(TGT_CHECK_$*) $$cases) > $(@D)/$*.log 2>&1; \
	then result=PASS; else result=FAIL; fi; \
	if [ "$$expect" = xfail ]; then \
	  if [ $$result = FAIL ]; then result=XFAIL; else result=XPASS; fi; \
	fi; \
	summary="$$(tail -1 $(@D)/$*.log)"; \
	[ $$result = XFAIL ] && summary="$$($(call tgt_reason,$*))"; \
	printf '%-6s %-16s %s\n' $$result $* "$$summary" > $@
