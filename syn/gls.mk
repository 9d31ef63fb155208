# =============================================================================
# gls.mk : gate-level runs of the synthesized netlist
# =============================================================================

GLS_NETLIST   ?= $(SYNTH_RESULTS)/1_2_yosys.v
GLS_DIR       := $(BUILD)/gls
GLS_CELL_DIR  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS      = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_VL_CELLS   = $(filter-out $(GLS_CELL_DIR)/asap7sc7p5t_SEQ_%,$(GLS_CELLS)) \
                 dv/gls/rfl_gls_seq_cells.sv
GLS_CASE      ?= main_4k
GLS_VFLAGS    ?=
GLS_LIMIT     ?= 0

GLS_RESET_TB  := dv/gls/rfl_gls_reset_tb.sv
GLS_RESET_BIN := $(GLS_DIR)/reset/rfl_gls_reset.vvp

GLS_PKGS      := rtl/rfl_pkg.sv rtl/rfl_reg_pkg.sv rtl/rfl_sova_pkg.sv

# Units run as gates inside the RTL top, or rfl_rdc for the whole netlist.
# GLS_FLAT=1 expands the cells of the whole netlist into its unit modules.
GLS_UNITS     ?= rfl_frontend rfl_equalizer rfl_framer rfl_outbuf rfl_sequencer \
                 rfl_regs_file rfl_regs_counters rfl_regs_snapshot
GLS_FLAT      ?=
GLS_WHOLE     := $(filter rfl_rdc,$(GLS_UNITS))
GLS_TB_DIR    := $(GLS_DIR)/$(if $(GLS_WHOLE),tb_block$(if $(GLS_FLAT),_flat),tb_units)
GLS_TB_BIN    := $(GLS_TB_DIR)/obj/rfl_tb
GLS_UNITS_V   := $(GLS_DIR)/units_netlist.v
GLS_TOP_V     := $(GLS_DIR)/rfl_rdc_netlist.v
GLS_FLAT_V    := $(GLS_DIR)/rfl_rdc_flat.v
GLS_COMB_V    := $(GLS_DIR)/comb_cells.v
GLS_RTL       := $(filter-out $(addprefix rtl/,$(addsuffix .sv,$(GLS_UNITS))),$(shell cat $(RTL_F)))
GLS_SOURCES   := $(if $(GLS_WHOLE), \
                   $(GLS_PKGS) dv/gls/rfl_rdc_gates.sv dv/gls/rfl_gls_fir_check.sv dv/gls/rfl_gls_bind.sv \
                   $(if $(GLS_FLAT),$(GLS_FLAT_V),$(GLS_TOP_V)), \
                   $(GLS_RTL) $(foreach u,$(GLS_UNITS),dv/gls/units/$(u)_gates.sv) $(GLS_UNITS_V))
GLS_BUILD_CELLS = $(if $(and $(GLS_WHOLE),$(GLS_FLAT)),,$(GLS_VL_CELLS))
GLS_MACRO_LIBS  = $(foreach m,fakeram7_2048x39 fakeregfile_32x46 fakeregfile_128x64, \
                    $(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

.PHONY: gls gls-netlist gls-top

gls: gls-reset gls-test gls-top

gls-netlist:
	@test -s $(GLS_NETLIST) || \
	  { echo "gls: no netlist at $(GLS_NETLIST), run make synth first"; exit 1; }
	@test -d $(GLS_CELL_DIR) || \
	  { echo "gls: no ASAP7 cell models at $(GLS_CELL_DIR), set FLOW_HOME"; exit 1; }

# =============================================================================
# Reset from X in Icarus
# =============================================================================

# Specify blocks of the cell models are not used in a zero-delay run, so the
# "ifnone" notices about them are dropped from the log
gls-reset: gls-netlist
	@mkdir -p $(GLS_DIR)/reset
	/usr/bin/time -f 'iverilog %e s, %M kB' iverilog -g2012 -o $(GLS_RESET_BIN) \
	  -s rfl_gls_reset_tb $(GLS_RESET_TB) $(GLS_NETLIST) $(GLS_CELLS) -f $(MODELS_F) \
	  > $(GLS_DIR)/reset/build.log 2>&1 || { tail -40 $(GLS_DIR)/reset/build.log; exit 1; }
	@grep -v 'sorry: ifnone' $(GLS_DIR)/reset/build.log || true
	@test -s $(GLS_RESET_BIN)
	/usr/bin/time -f 'vvp %e s, %M kB' vvp -n $(GLS_RESET_BIN) 2>&1 | tee $(GLS_DIR)/reset/run.log
	@grep -q '^GLS RESET PASSED' $(GLS_DIR)/reset/run.log

# =============================================================================
# One top-level case in Verilator
# =============================================================================

# The netlist top is renamed so the shell can take the RTL name
$(GLS_TOP_V): $(GLS_NETLIST)
	@mkdir -p $(GLS_DIR)
	sed 's/^module rfl_rdc(/module rfl_rdc_netlist(/' $< > $@
	@grep -q '^module rfl_rdc_netlist(' $@

# Yosys cannot read the conditional specify paths or the UDP tables of the
# platform models, and the combinational cells need neither, so both are cut
$(GLS_COMB_V): $(filter-out %_SEQ_RVT_TT_220101.v,$(GLS_CELLS))
	@mkdir -p $(GLS_DIR)
	sed '/^\s*specify\b/,/^\s*endspecify\b/d; /^primitive\b/,/^endprimitive\b/d' $^ > $@

# Every cell instance becomes the expressions of its model inside the unit
# module that holds it. The unit modules and the macros stay as they are.
GLS_FLAT_YS = read_verilog -sv dv/gls/rfl_gls_seq_cells.sv; \
              read_verilog $(GLS_COMB_V); \
              read_liberty -lib $(GLS_MACRO_LIBS); \
              read_verilog $(GLS_TOP_V); \
              hierarchy -check -top rfl_rdc_netlist; \
              proc; \
              setattr -mod -set keep_hierarchy 1 rfl_rdc_netlist *$$rfl_rdc.*; \
              flatten; \
              hierarchy -top rfl_rdc_netlist; \
              opt_clean -purge; \
              write_verilog -noattr $(GLS_FLAT_V)

$(GLS_FLAT_V): $(GLS_TOP_V) $(GLS_COMB_V) dv/gls/rfl_gls_seq_cells.sv
	/usr/bin/time -f 'yosys %e s, %M kB' yosys -q -l $(GLS_DIR)/flatten.log -p '$(GLS_FLAT_YS)' || \
	  { rm -f $@; exit 1; }

$(GLS_UNITS_V): $(GLS_NETLIST) $(GLS_DIR)/units.txt syn/gls_units.awk
	awk -v units='$(GLS_UNITS)' -f syn/gls_units.awk $(GLS_NETLIST) $(GLS_NETLIST) > $@ || \
	  { rm -f $@; exit 1; }

# Rewritten only when the unit list changes, so that the binary follows it
$(GLS_DIR)/units.txt: FORCE
	@mkdir -p $(GLS_DIR)
	@echo '$(GLS_UNITS)' | cmp -s - $@ || echo '$(GLS_UNITS)' > $@

.PHONY: FORCE
FORCE:

$(GLS_TB_BIN): $(GLS_SOURCES) $(GLS_DIR)/units.txt dv/gls/rfl_gls_seq_cells.sv $(wildcard dv/tb/*) \
               $(wildcard dv/models/*)
	@mkdir -p $(GLS_TB_DIR)
	@echo "gls-test: gates for $(GLS_UNITS), $$(grep -cE '^ +[A-Za-z0-9_]+_ASAP7_75t_R ' \
	  $(if $(GLS_WHOLE),$(GLS_TOP_V),$(GLS_UNITS_V))) cells"
	/usr/bin/time -f 'verilator %e s, %M kB' timeout $(GLS_LIMIT) \
	  $(TB_VERILATOR) $(TB_VFLAGS) $(GLS_VFLAGS) -Wno-SPECIFYIGN \
	  $(GLS_SOURCES) $(GLS_BUILD_CELLS) -f $(TB_MODELS_F) -f dv/tb/tb.f \
	  --Mdir $(GLS_TB_DIR)/obj -o rfl_tb > $(GLS_TB_DIR)/build.log 2>&1 || \
	  { tail -40 $(GLS_TB_DIR)/build.log; rm -f $@; exit 1; }
	@tail -1 $(GLS_TB_DIR)/build.log

# The case runs through the top-level case runner on the gate-level binary
gls-test: gls-netlist $(GLS_TB_BIN)
	@rm -rf $(GLS_TB_DIR)/cases
	@/usr/bin/time -f 'case %e s, %M kB' $(MAKE) --no-print-directory -f dv/tests.mk \
	  SHELL=$(SHELL) tb-case-$(GLS_CASE) TB_DIR=$(GLS_TB_DIR) LANES=8 TAPS=12 DEPTH=32
	@grep -h 'sectors,\|FIR output\|TEST' $(GLS_TB_DIR)/cases/$(GLS_CASE)/run.log || true
	@grep -q '^PASS ' $(GLS_TB_DIR)/cases/$(GLS_CASE)/result

# =============================================================================
# One top-level case on the whole netlist
# =============================================================================

# The whole netlist keeps the unit modules under their netlist names, so the
# testbench's timing, gain and mark probes, which bind to rfl_timing,
# rfl_frontend and rfl_framer, find no instance and are left out. The case
# checks nothing that needs them. Verilator builds the netlist with its cells expanded
# (GLS_FLAT), because with the cell instances kept it had not finished
# after 23 minutes. The build is stopped after GLS_TOP_LIMIT
# seconds.
GLS_TOP_CASE   ?= main_4k
GLS_TOP_LIMIT  ?= 5400
GLS_TOP_VFLAGS ?= -O1 -CFLAGS -O0 --verilate-jobs 2 --stats

gls-top: gls-netlist
	@$(MAKE) --no-print-directory gls-test GLS_UNITS=rfl_rdc GLS_FLAT=1 GLS_CASE=$(GLS_TOP_CASE) \
	  GLS_LIMIT=$(GLS_TOP_LIMIT) GLS_VFLAGS='$(GLS_TOP_VFLAGS)'
