# =============================================================================
# unit.mk : register block and sequencer abort testbench
# =============================================================================

UNIT_SEQ_ABORT_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
UNIT_SEQ_ABORT_ROOT  := $(abspath $(UNIT_SEQ_ABORT_DIR)/../../..)
UNIT_SEQ_ABORT_BUILD ?= $(UNIT_SEQ_ABORT_ROOT)/build/unit-seq-abort
UNIT_SEQ_ABORT_BIN   := $(UNIT_SEQ_ABORT_BUILD)/Vtb_seq_abort

UNIT_SEQ_ABORT_SOURCES := $(addprefix $(UNIT_SEQ_ABORT_ROOT)/rtl/, \
	rfl_pkg.sv rfl_reg_pkg.sv rfl_sync.sv rfl_cdc_fifo.sv rfl_regs_cfg.sv rfl_regs_file.sv \
	rfl_regs_counters.sv rfl_regs_snapshot.sv rfl_regs.sv rfl_seq_inflight.sv rfl_sequencer.sv) \
	$(UNIT_SEQ_ABORT_ROOT)/dv/unit/seq_abort/tb_seq_abort.sv

UNIT_SEQ_ABORT_VFLAGS := --binary --timing --assert -j 2 --top-module tb_seq_abort \
	--timescale 1ps/1ps --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

# pclk periods from four times faster than clk to four times slower
UNIT_SEQ_ABORT_PCLKS := 631 1000 2503 3100 9700

TESTS += unit-seq-abort

.PHONY: unit-seq-abort $(addprefix unit-seq-abort-,$(UNIT_SEQ_ABORT_PCLKS))
unit-seq-abort: $(addprefix unit-seq-abort-,$(UNIT_SEQ_ABORT_PCLKS))

$(addprefix unit-seq-abort-,$(UNIT_SEQ_ABORT_PCLKS)): unit-seq-abort-%: $(UNIT_SEQ_ABORT_BIN)
	$< +verilator+rand+reset+2 +pclk_ps=$* > $(UNIT_SEQ_ABORT_BUILD)/pclk_$*.log 2>&1 || \
	  { tail -30 $(UNIT_SEQ_ABORT_BUILD)/pclk_$*.log; exit 1; }
	grep '^TEST PASSED' $(UNIT_SEQ_ABORT_BUILD)/pclk_$*.log

$(UNIT_SEQ_ABORT_BIN): $(UNIT_SEQ_ABORT_SOURCES)
	mkdir -p $(UNIT_SEQ_ABORT_BUILD)
	verilator $(UNIT_SEQ_ABORT_VFLAGS) --Mdir $(UNIT_SEQ_ABORT_BUILD) -o Vtb_seq_abort \
		$(UNIT_SEQ_ABORT_SOURCES)
