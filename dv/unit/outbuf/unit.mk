# =============================================================================
# unit.mk : output-buffer unit testbench
# =============================================================================

UNIT_OUTBUF_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
UNIT_OUTBUF_ROOT  := $(abspath $(UNIT_OUTBUF_DIR)/../../..)
UNIT_OUTBUF_BUILD ?= $(UNIT_OUTBUF_ROOT)/build/unit-outbuf
UNIT_OUTBUF_SEED  ?= 1

UNIT_OUTBUF_SOURCES := \
	$(UNIT_OUTBUF_ROOT)/rtl/rfl_pkg.sv \
	$(UNIT_OUTBUF_ROOT)/dv/models/fakeram7_2048x39.sv \
	$(UNIT_OUTBUF_ROOT)/rtl/rfl_sp_ram.sv \
	$(UNIT_OUTBUF_ROOT)/rtl/rfl_ob_data.sv \
	$(UNIT_OUTBUF_ROOT)/rtl/rfl_outbuf.sv \
	$(UNIT_OUTBUF_ROOT)/dv/unit/outbuf/tb_outbuf.sv

UNIT_OUTBUF_VFLAGS := --binary --timing --assert -j 2 --top-module tb_outbuf \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

TESTS += unit-outbuf

# P = 8 runs every phase, P = 4 a shorter random phase
.PHONY: unit-outbuf unit-outbuf-p8 unit-outbuf-p4
unit-outbuf: unit-outbuf-p8 unit-outbuf-p4

unit-outbuf-p8 unit-outbuf-p4: unit-outbuf-p%: $(UNIT_OUTBUF_BUILD)/p%/Vtb_outbuf
	$< +verilator+rand+reset+2 +seed=$(UNIT_OUTBUF_SEED)

$(UNIT_OUTBUF_BUILD)/p8/Vtb_outbuf: $(UNIT_OUTBUF_SOURCES)
	mkdir -p $(UNIT_OUTBUF_BUILD)/p8
	verilator $(UNIT_OUTBUF_VFLAGS) -GLanes=8 -GRandomReads=60 \
		--Mdir $(UNIT_OUTBUF_BUILD)/p8 -o Vtb_outbuf $(UNIT_OUTBUF_SOURCES)

$(UNIT_OUTBUF_BUILD)/p4/Vtb_outbuf: $(UNIT_OUTBUF_SOURCES)
	mkdir -p $(UNIT_OUTBUF_BUILD)/p4
	verilator $(UNIT_OUTBUF_VFLAGS) -GLanes=4 -GRandomReads=20 \
		--Mdir $(UNIT_OUTBUF_BUILD)/p4 -o Vtb_outbuf $(UNIT_OUTBUF_SOURCES)
