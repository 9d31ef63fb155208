# =============================================================================
# unit.mk : SOVA detector smoke testbench
# =============================================================================

UNIT_SOVA_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
UNIT_SOVA_ROOT  := $(abspath $(UNIT_SOVA_DIR)/../../..)
UNIT_SOVA_BUILD ?= $(UNIT_SOVA_ROOT)/build/unit-sova
UNIT_SOVA_SEED  ?= 1

UNIT_SOVA_SOURCES := \
	$(UNIT_SOVA_ROOT)/rtl/rfl_pkg.sv \
	$(UNIT_SOVA_ROOT)/rtl/rfl_reg_pkg.sv \
	$(UNIT_SOVA_ROOT)/rtl/rfl_sova_pkg.sv \
	$(UNIT_SOVA_ROOT)/rtl/rfl_clock_gate.sv \
	$(UNIT_SOVA_ROOT)/rtl/rfl_rf_ram.sv \
	$(wildcard $(UNIT_SOVA_ROOT)/dv/models/fakeregfile_*.sv) \
	$(UNIT_SOVA_ROOT)/rtl/rfl_sova_bm.sv \
	$(UNIT_SOVA_ROOT)/rtl/rfl_sova_acs.sv \
	$(UNIT_SOVA_ROOT)/rtl/rfl_sova_surv.sv \
	$(UNIT_SOVA_ROOT)/rtl/rfl_sova_engine.sv \
	$(UNIT_SOVA_ROOT)/rtl/rfl_sova_dispatch.sv \
	$(UNIT_SOVA_ROOT)/rtl/rfl_sova_collect.sv \
	$(UNIT_SOVA_ROOT)/rtl/rfl_sova_side_fifo.sv \
	$(UNIT_SOVA_ROOT)/rtl/rfl_sova.sv \
	$(UNIT_SOVA_ROOT)/dv/unit/sova/tb_sova.sv

UNIT_SOVA_VFLAGS := --binary --timing --assert -j 2 --top-module tb_sova \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-O2 -CFLAGS "-O1 -std=c++17"

# Lanes and depth of each build: the default, every other depth
# and the P = 4 builds with the fewest and the most engines
UNIT_SOVA_BUILDS := 8_32 8_16 8_48 8_64 4_16 4_64

UNIT_SOVA_RUNS := $(addprefix unit-sova-p,$(UNIT_SOVA_BUILDS))

.PHONY: unit-sova $(UNIT_SOVA_RUNS)
unit-sova: $(UNIT_SOVA_RUNS)

$(UNIT_SOVA_RUNS): unit-sova-p%: $(UNIT_SOVA_BUILD)/p%/Vtb_sova
	$< +verilator+rand+reset+2 +seed=$(UNIT_SOVA_SEED)

$(UNIT_SOVA_BUILD)/p%/Vtb_sova: $(UNIT_SOVA_SOURCES)
	mkdir -p $(UNIT_SOVA_BUILD)/p$*
	verilator $(UNIT_SOVA_VFLAGS) \
		+define+SOVA_LANES=$(word 1,$(subst _, ,$*)) +define+SOVA_DEPTH=$(word 2,$(subst _, ,$*)) \
		--Mdir $(UNIT_SOVA_BUILD)/p$* -o Vtb_sova $(UNIT_SOVA_SOURCES)

TESTS += unit-sova
