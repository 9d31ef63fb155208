# =============================================================================
# lock_sweep.mk : lock over SNR and sync-mark loss, outside CI
# =============================================================================

LOCK_SNRS  ?= 24.5 25 26
LOCK_CASES := lock_plus lock_minus
LOCK_FROM  := dv/tests/cases/targets.cases
LOCK_DIR   := $(BUILD)/lock_snr

.PHONY: test-lock-snr

# The lock cases of the targets file rerun at each SNR, JOBS at a time. The
# target names the lowest SNR at which both offsets lock 99 of 100 reads and
# fails when none does. A run that prints no count fails the whole sweep.
test-lock-snr: $(TB_BIN)
	@rm -rf $(LOCK_DIR)
	@$(MAKE) --no-print-directory -k -j$(JOBS) \
	  $(foreach s,$(LOCK_SNRS),$(foreach c,$(LOCK_CASES),$(LOCK_DIR)/$(s)/$(c)/count)) || true
	@status=0; lowest=; \
	for s in $(LOCK_SNRS); do \
	  both=1; line="SNR $$s dB:"; \
	  for c in $(LOCK_CASES); do \
	    f=$(LOCK_DIR)/$$s/$$c/count; \
	    if [ ! -s $$f ]; then line="$$line $$c no count (run failed)"; both=0; status=1; continue; fi; \
	    read -r locked total required passed < $$f; \
	    line="$$line $$c $$locked of $$total"; \
	    [ "$$passed" = 1 ] || [ $$locked -lt $$required ] || line="$$line (failed another check)"; \
	    { [ "$$passed" = 1 ] && [ $$locked -ge $$required ]; } || both=0; \
	  done; \
	  echo "$$line" | tee -a $(LOCK_DIR)/summary.txt; \
	  [ $$both = 1 ] && [ -z "$$lowest" ] && lowest=$$s; \
	done; \
	if [ $$status != 0 ]; then echo "FAIL   test-lock-snr: a run gave no count, logs in $(LOCK_DIR)"; exit 1; fi; \
	if [ -z "$$lowest" ]; then echo "FAIL   test-lock-snr: no SNR of $(LOCK_SNRS) dB locks 99 of 100 reads at both offsets"; exit 1; fi; \
	echo "PASS   test-lock-snr: lowest SNR with 99 of 100 reads locked at both offsets $$lowest dB" | tee -a $(LOCK_DIR)/summary.txt

# One run: the case line with its SNR replaced, then plan, waveform and run.
# The count file holds locked, reads, required and whether the run passed.
$(LOCK_DIR)/%/count:
	@snr=$$(dirname $*); name=$$(basename $*); dir=$(@D); mkdir -p $$dir; \
	line=$$(grep -E "^$$name[[:space:]]" $(LOCK_FROM) | sed 's/#.*//'); \
	read -r _ seed _ _ lanes args <<< "$$line"; \
	echo " $$args " | grep -q ' +snr_db=[0-9.]* ' || { echo "$$name: no +snr_db in $(LOCK_FROM)"; exit 1; }; \
	args=$$(echo " $$args " | sed "s/ +snr_db=[0-9.]* / +snr_db=$$snr /"); \
	bin=$(BUILD)/tb/p$${lanes}_t$(TAPS)_d$(DEPTH)/obj/rfl_tb; \
	[ -x $$bin ] || { echo "$$name: no testbench for $$lanes lanes"; exit 1; }; \
	$$bin +plan=$$dir/case.scn +seed=$$seed $$args > $$dir/plan.log 2>&1 && \
	$(TB_WAVEGEN) $$dir/case.scn $$dir/case.wave $$dir/case.regs > $$dir/wavegen.log 2>&1 && \
	{ $$bin +run=$$dir/case +seed=$$seed $$args +verilator+rand+reset+2 +verilator+seed+$$seed \
	    > $$dir/run.log 2>&1; true; } || exit 1; \
	count=$$(sed -n 's/.*TIMING locked \([0-9]*\) of \([0-9]*\), \([0-9]*\) required.*/\1 \2 \3/p' $$dir/run.log); \
	[ -n "$$count" ] || { echo "$$name at $$snr dB: no lock count in $$dir/run.log"; exit 1; }; \
	passed=0; grep -q '^TEST PASSED' $$dir/run.log && passed=1; \
	echo "$$count $$passed" > $@; \
	printf '%-10s %5s dB  locked %s\n' $$name $$snr "$$(echo $$count | awk '{print $$1 " of " $$2}')"

# Sync-mark distances and read loss per SYNC_TOL, from the floating-point
# chain at the operating point and from the RTL dumps of the 24.0 dB BER
# cases, which make test-targets leaves in its folders
SYNC_CASES ?= $(addprefix $(abspath $(BUILD))/targets/,ber_240 ber_240b ber_240c)

.PHONY: sync-mark
sync-mark:
	mkdir -p $(BUILD)/py
	cd dv/py && $(TB_PYTHON) sync_mark.py $(SYNC_CASES) > $(abspath $(BUILD))/py/sync_mark.txt; \
	status=$$?; cat $(abspath $(BUILD))/py/sync_mark.txt; exit $$status
