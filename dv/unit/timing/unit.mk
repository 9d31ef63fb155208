# =============================================================================
# unit.mk : timing-recovery unit testbench
# =============================================================================

UNIT_TIMING_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
UNIT_TIMING_ROOT  := $(abspath $(UNIT_TIMING_DIR)/../../..)
UNIT_TIMING_BUILD ?= $(UNIT_TIMING_ROOT)/build/unit-timing
UNIT_TIMING_SEED  ?= 1

UNIT_TIMING_SOURCES := \
	$(UNIT_TIMING_ROOT)/rtl/rfl_pkg.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_reg_pkg.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_cordic.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_subfilt.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_nco.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_horner.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_repack.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_pd.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_loop.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_lock.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_lsq.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_zps.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_snr.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_pattern.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_tim_norm.sv \
	$(UNIT_TIMING_ROOT)/rtl/rfl_timing.sv \
	$(UNIT_TIMING_ROOT)/dv/unit/timing/tb_timing.sv

UNIT_TIMING_VFLAGS := --binary --timing --assert -j 2 --top-module tb_timing \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-CFLAGS "-O1"

TESTS += unit-timing

# P = 8 is the default build, P = 4 the narrow one
.PHONY: unit-timing unit-timing-p8 unit-timing-p4
unit-timing: unit-timing-p8 unit-timing-p4

unit-timing-p8 unit-timing-p4: unit-timing-p%: $(UNIT_TIMING_BUILD)/p%/Vtb_timing
	$< +verilator+rand+reset+2 +verilator+seed+$(UNIT_TIMING_SEED)

$(UNIT_TIMING_BUILD)/p8/Vtb_timing: $(UNIT_TIMING_SOURCES)
	mkdir -p $(UNIT_TIMING_BUILD)/p8
	verilator $(UNIT_TIMING_VFLAGS) -GLanes=8 \
		--Mdir $(UNIT_TIMING_BUILD)/p8 -o Vtb_timing $(UNIT_TIMING_SOURCES)

$(UNIT_TIMING_BUILD)/p4/Vtb_timing: $(UNIT_TIMING_SOURCES)
	mkdir -p $(UNIT_TIMING_BUILD)/p4
	verilator $(UNIT_TIMING_VFLAGS) -GLanes=4 \
		--Mdir $(UNIT_TIMING_BUILD)/p4 -o Vtb_timing $(UNIT_TIMING_SOURCES)
