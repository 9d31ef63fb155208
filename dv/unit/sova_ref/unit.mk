# =============================================================================
# unit.mk : SOVA detector against the bit-exact reference model
# =============================================================================
#
# tb_sova_ref plays y streams and detector tables from files into rfl_sova
# and logs every LLR word with its clock. sova_ref.py writes the stimuli and
# checks each log against the fixed-point model of the detection algorithm,
# at P = 8 with D = 16, 32 and 64 and at P = 4 with D = 32. Every build runs
# the following streams of SOVA_REF_BITS bits each.
#
#   clean_reset     noiseless target levels, reset tables
#   noisy_reset     channel and trained FIR at about BER 1e-3, reset tables
#   noisy_trained   the same channel, trained predictors, weights and biases
#   random          uniform 8-bit y, random tables and LLR_SCALE
#   near            target levels with noise, random tables near the target
#   ties            runs of y = 0 with coarse weights, so path metrics tie
#   small_delta     target levels with noise of 10 LSB and fine weights, so at
#                   least 20 % of the reliabilities are 0 (metric differences
#                   below 2^REL_SHIFT), random REL_SHIFT 5 to 7 and LLR_SCALE
#   bubbles         noisy_trained data with 5 % input bubbles, LLR_SCALE 6
#
# Every LLR and sideband must match the model, and a stream fails if fewer
# words came out than are due or if valid_o is ever unknown. Continuous
# streams must show no output bubble and a latency of exactly L_r + 3 clocks,
# within W + B/P + 16. With bubbles, word n must leave two clocks after input
# word n + L_r + 1. The model BER of each noisy stream must lie between 5e-5
# and 1e-2.
#
# Tables are random in LLR_SCALE and REL_SHIFT wherever they are random, and
# the channel streams run at the reset LLR_SCALE and REL_SHIFT. Every stream is
# also held against the model run from bit 1000 on in pieces of four blocks,
# in the design's block phase, the way the BER loss table runs it.
#
# The noisy streams also compare whole blocks with a continuous SOVA of the
# same D and U. The tolerance is a proposal: at most 0.1 % of the LLRs in the
# first and last U bits of a block may differ, and none in the middle.

SOVA_REF_DIR    := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
SOVA_REF_ROOT   := $(abspath $(SOVA_REF_DIR)/../../..)
SOVA_REF_BUILD  ?= $(SOVA_REF_ROOT)/build/unit-sova-ref
SOVA_REF_SEED   ?= 7
SOVA_REF_BITS   ?= 12800
SOVA_REF_BUILDS := 8x32 8x16 8x64 4x32

SOVA_REF_RTL := \
	$(SOVA_REF_ROOT)/rtl/rfl_pkg.sv \
	$(SOVA_REF_ROOT)/rtl/rfl_sova_pkg.sv \
	$(SOVA_REF_ROOT)/rtl/rfl_clock_gate.sv \
	$(SOVA_REF_ROOT)/rtl/rfl_rf_ram.sv \
	$(wildcard $(SOVA_REF_ROOT)/dv/models/fakeregfile_*.sv) \
	$(filter-out %/rfl_sova_pkg.sv,$(wildcard $(SOVA_REF_ROOT)/rtl/rfl_sova*.sv))

SOVA_REF_SOURCES := $(SOVA_REF_RTL) $(SOVA_REF_ROOT)/dv/unit/sova_ref/tb_sova_ref.sv
SOVA_REF_PY      := $(SOVA_REF_ROOT)/dv/unit/sova_ref/sova_ref.py

SOVA_REF_VFLAGS := --binary --timing --assert -j 2 --top-module tb_sova_ref \
	--timescale 1ps/1ps --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -CFLAGS -O0

sova_ref_lanes = $(word 1,$(subst x, ,$(1)))
sova_ref_depth = $(word 2,$(subst x, ,$(1)))
sova_ref_bin   = $(SOVA_REF_BUILD)/p$(call sova_ref_lanes,$(1))_d$(call sova_ref_depth,$(1))/obj/Vtb

TESTS += unit-sova-ref

# The stimuli of every build come first, then each build plays its streams
# and checks them
SOVA_REF_RUNS := $(addprefix unit-sova-ref-,$(SOVA_REF_BUILDS))

.PHONY: unit-sova-ref unit-sova-ref-gen $(SOVA_REF_RUNS)
unit-sova-ref: $(SOVA_REF_RUNS)

unit-sova-ref-gen:
	python3 $(SOVA_REF_PY) gen --out $(SOVA_REF_BUILD) --builds $(SOVA_REF_BUILDS) \
	  --bits $(SOVA_REF_BITS) --seed $(SOVA_REF_SEED)

$(SOVA_REF_RUNS): unit-sova-ref-%: unit-sova-ref-gen
	@fail=0; \
	dir=$(SOVA_REF_BUILD)/p$(call sova_ref_lanes,$*)_d$(call sova_ref_depth,$*); \
	for s in $$(cat $$dir/streams); do \
	  rm -f $$dir/$$s.log; \
	  $$dir/obj/Vtb +stim=$$dir/$$s.stim +cfg=$$dir/$$s.cfg +log=$$dir/$$s.log \
	    +verilator+rand+reset+2 +verilator+seed+$(SOVA_REF_SEED) > $$dir/$$s.sim 2>&1 || \
	    { echo "FAIL  simulation p$(call sova_ref_lanes,$*)_d$(call sova_ref_depth,$*) $$s"; tail -5 $$dir/$$s.sim; fail=1; }; \
	done; \
	python3 $(SOVA_REF_PY) check $$dir --seed $(SOVA_REF_SEED) || fail=1; \
	[ $$fail -eq 0 ]

define SOVA_REF_BUILD_RULE
$(call sova_ref_bin,$(1)): $(SOVA_REF_SOURCES)
	mkdir -p $$(dir $$@)
	verilator $(SOVA_REF_VFLAGS) -GLANES=$(call sova_ref_lanes,$(1)) \
	  -GDEPTH=$(call sova_ref_depth,$(1)) --Mdir $$(dir $$@) -o Vtb $(SOVA_REF_SOURCES) \
	  > $$(dir $$@)build.log 2>&1 || { tail -30 $$(dir $$@)build.log; exit 1; }
endef
$(foreach b,$(SOVA_REF_BUILDS),$(eval $(call SOVA_REF_BUILD_RULE,$(b))))
$(foreach b,$(SOVA_REF_BUILDS),$(eval unit-sova-ref-$(b): $(call sova_ref_bin,$(b))))

# LLR magnitudes of the model at the reset LLR_SCALE and REL_SHIFT, 23.6 dB,
# 10 records of 200,000 bits: at most 20 % at 31, and every magnitude with at
# least 20 expected errors within a factor of 2 of them
SOVA_LLR_PY := $(SOVA_REF_ROOT)/dv/unit/sova_ref/sova_llr.py

TESTS += unit-sova-llr

.PHONY: unit-sova-llr
unit-sova-llr:
	python3 $(SOVA_LLR_PY) --seed $(SOVA_REF_SEED)
