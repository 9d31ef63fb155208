# =============================================================================
# formal.mk : output-buffer proofs and their SVA run in Verilator
# =============================================================================
#
# The proofs run on a reduced build (P = 4, 16-bit sectors, two queue entries,
# four reads open). The local and fifo tasks are unbounded, the sectors and
# ends tasks are bounded proofs of depth 15, and the reach task requires every
# cover within depth 14. A task that fails, times out or ends undecided fails
# the target.

FORMAL_OUTBUF_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_OUTBUF_ROOT  := $(abspath $(FORMAL_OUTBUF_DIR)/../../..)
FORMAL_OUTBUF_BUILD ?= $(FORMAL_OUTBUF_ROOT)/build/formal-outbuf
FORMAL_OUTBUF_SEEDS ?= 1 2 3

FORMAL_OUTBUF_SOURCES := \
	$(FORMAL_OUTBUF_ROOT)/rtl/rfl_pkg.sv \
	$(FORMAL_OUTBUF_ROOT)/dv/formal/outbuf/rfl_sp_ram_formal.sv \
	$(FORMAL_OUTBUF_ROOT)/rtl/rfl_ob_data.sv \
	$(FORMAL_OUTBUF_ROOT)/rtl/rfl_outbuf.sv \
	$(FORMAL_OUTBUF_ROOT)/dv/formal/outbuf/rfl_ob_formal.sv \
	$(FORMAL_OUTBUF_ROOT)/dv/formal/outbuf/rfl_ob_data_formal.sv \
	$(FORMAL_OUTBUF_ROOT)/dv/formal/outbuf/rfl_ob_formal_sva.sv \
	$(FORMAL_OUTBUF_ROOT)/dv/formal/outbuf/rfl_ob_formal_tb.sv

FORMAL_OUTBUF_VFLAGS := --binary --timing --assert -j 2 --top-module rfl_ob_formal_tb \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

FORMAL_OUTBUF_TASKS := local fifo reach sectors ends
FORMAL_OUTBUF_PROOFS := $(addprefix formal-outbuf-proof-,$(FORMAL_OUTBUF_TASKS))
FORMAL_OUTBUF_RUNS   := $(foreach s,$(FORMAL_OUTBUF_SEEDS),formal-outbuf-sva-p4-$(s) formal-outbuf-sva-p8-$(s))

.PHONY: formal-outbuf formal-outbuf-proof formal-outbuf-sva $(FORMAL_OUTBUF_PROOFS) $(FORMAL_OUTBUF_RUNS)

formal-outbuf: formal-outbuf-proof formal-outbuf-sva

# sby resolves its file list from the working directory. Each task runs on
# its own so that its timeout is not spent waiting for another. Each gets
# its own folder with -d, because tasks under one prefix share a status
# database that parallel runs corrupt.
formal-outbuf-proof: $(FORMAL_OUTBUF_PROOFS)

$(FORMAL_OUTBUF_PROOFS): formal-outbuf-proof-%:
	rm -rf $(FORMAL_OUTBUF_BUILD)/proof/outbuf_$*
	mkdir -p $(FORMAL_OUTBUF_BUILD)/proof
	cd $(FORMAL_OUTBUF_DIR) && sby -d $(FORMAL_OUTBUF_BUILD)/proof/outbuf_$* -f outbuf.sby $*
	grep -q '^PASS' $(FORMAL_OUTBUF_BUILD)/proof/outbuf_$*/status

formal-outbuf-sva: $(FORMAL_OUTBUF_RUNS)

define FORMAL_OUTBUF_SVA_RULE
formal-outbuf-sva-$(1)-$(2): $(FORMAL_OUTBUF_BUILD)/$(1)/Vtb
	$$< +verilator+rand+reset+2 +seed=$(2)
endef
$(foreach b,p4 p8,$(foreach s,$(FORMAL_OUTBUF_SEEDS),$(eval $(call FORMAL_OUTBUF_SVA_RULE,$(b),$(s)))))

$(FORMAL_OUTBUF_BUILD)/p4/Vtb: $(FORMAL_OUTBUF_SOURCES)
	mkdir -p $(FORMAL_OUTBUF_BUILD)/p4
	verilator $(FORMAL_OUTBUF_VFLAGS) -GLanes=4 -GSectorBits=16 \
		--Mdir $(FORMAL_OUTBUF_BUILD)/p4 -o Vtb $(FORMAL_OUTBUF_SOURCES)

$(FORMAL_OUTBUF_BUILD)/p8/Vtb: $(FORMAL_OUTBUF_SOURCES)
	mkdir -p $(FORMAL_OUTBUF_BUILD)/p8
	verilator $(FORMAL_OUTBUF_VFLAGS) -GLanes=8 -GSectorBits=32 \
		--Mdir $(FORMAL_OUTBUF_BUILD)/p8 -o Vtb $(FORMAL_OUTBUF_SOURCES)
