# =============================================================================
# ber_loss.mk : BER gap interval and loss table, outside make ci
# =============================================================================

BL_CASES := dv/tests/cases/ber_loss.cases
BL_DIR   := $(BUILD)/ber_loss
BL_TB    := $(BL_DIR)/tb/obj/rfl_tb
BL_LIST   = $(shell sed 's/\#.*//' $(BL_CASES) | awk 'NF { print $$1 }')

.PHONY: ber-loss ber-loss-sim

# The testbench is built once more with the equalizer recorder bound in
$(BL_TB): $(TB_SOURCES) dv/ber_loss/rfl_tb_eq_record.sv
	@mkdir -p $(BL_DIR)/tb
	$(TB_VERILATOR) $(TB_VFLAGS) -f $(TB_RTL_F) -f $(TB_MODELS_F) -f dv/tb/tb.f \
	  dv/ber_loss/rfl_tb_eq_record.sv --Mdir $(BL_DIR)/tb/obj -o rfl_tb \
	  > $(BL_DIR)/tb/build.log 2>&1 || { tail -40 $(BL_DIR)/tb/build.log; exit 1; }

# One case: plan, waveform and trained registers, run with the sector dump and
# the equalizer record
$(BL_DIR)/cases/%/result: $(BL_TB) $(BL_CASES)
	@line=$$(grep -E '^$*[[:space:]]' $(BL_CASES) | head -n 1); \
	read -r name seed args <<< "$${line%%#*}"; \
	dir=$(@D); rm -rf $$dir; mkdir -p $$dir; \
	if $(BL_TB) +plan=$$dir/case.scn +seed=$$seed $$args > $$dir/plan.log 2>&1 && \
	   $(TB_WAVEGEN) $$dir/case.scn $$dir/case.wave $$dir/case.regs > $$dir/wavegen.log 2>&1 && \
	   $(BL_TB) +run=$$dir/case +seed=$$seed $$args +dump=$$dir/case.dump \
	     +eq_record=$$dir/case.eq +verilator+rand+reset+2 +verilator+seed+$$seed \
	     > $$dir/run.log 2>&1 && grep -q '^TEST PASSED' $$dir/run.log; then \
	  result=PASS; else result=FAIL; fi; \
	printf '%-6s %-10s seed %-5s %s\n' $$result $$name $$seed \
	  "$$(grep -h 'bits checked\|TIMING slips' $$dir/run.log | sed 's/^[0-9]* INFO  //' | paste -sd ';')" > $@

ber-loss-sim:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach n,$(BL_LIST),$(BL_DIR)/cases/$(n)/result) || true
	@cat $(foreach n,$(BL_LIST),$(BL_DIR)/cases/$(n)/result) > $(BL_DIR)/cases.txt; \
	cat $(BL_DIR)/cases.txt; ! grep -q '^FAIL' $(BL_DIR)/cases.txt

# Every case must deliver its data, or the check fails
ber-loss: ber-loss-sim
	cd dv/py && $(TB_PYTHON) ber_loss.py --jobs $(JOBS) --save $(abspath $(BL_DIR))/cases.pickle \
	  $(foreach n,$(BL_LIST),$(abspath $(BL_DIR)/cases/$(n))) | tee $(abspath $(BL_DIR))/ber_loss.log
