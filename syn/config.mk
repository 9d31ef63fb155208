# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================

# The whole block for synthesis, one unit (RFL_UNIT) for layout
RFL_UNIT                   ?= rfl_rdc
export DESIGN_NAME          = $(RFL_UNIT)
export DESIGN_NICKNAME      = $(RFL_UNIT)
export PLATFORM             = asap7

RFL_ROOT                   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# A unit laid out at a reduced size is a shell of its own name under syn/
export VERILOG_FILES        = $(addprefix $(RFL_ROOT)/,$(shell grep -v '^\s*\(#\|$$\)' $(RFL_ROOT)/rtl/rfl_rdc.f)) \
                              $(wildcard $(RFL_ROOT)/syn/$(RFL_UNIT).sv)
export SDC_FILE             = $(RFL_ROOT)/syn/constraints.sdc
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
# The clock gate wrapper instantiates the library ICG under RFL_ASAP7_CELLS
export VERILOG_DEFINES      = -D SYNTHESIS -D RFL_ASAP7_CELLS

# Output-buffer data RAM and SOVA register files
RFL_MACROS                 := fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS      = $(foreach m,$(RFL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS      = $(foreach m,$(RFL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY      = fake.*
export MACRO_PLACE_HALO     = 2 2

# Corners
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Adders stay generic, the ripple map is slower than the alternatives
export ADDER_MAP_FILE       =

# The equalizer shell of the whole block is kept as a module, because the
# gate-level runs bind their FIR check and gate shell to it. Its lanes,
# slicer, LMS and trim are listed too, because Yosys sizes no module below
# one that is already kept and would flatten them into the shell.
ifeq ($(RFL_UNIT),rfl_rdc)
RFL_EQ                     := rfl_rdc.u_equalizer
export SYNTH_KEEP_MODULES   = rfl_equalizer$$$(RFL_EQ) \
                              $(foreach l,0 1 2 3 4 5 6 7,rfl_eq_fir_lane$$$(RFL_EQ).g_lane[$(l)].u_fir_lane) \
                              $(foreach m,slicer lms trim,rfl_eq_$(m)$$$(RFL_EQ).u_$(m))
endif

export CORE_UTILIZATION     = 40
export PLACE_DENSITY        = 0.55

# Units whose ports need a longer die edge than 40 % utilization gives
RFL_PIN_LIMITED            := rfl_sequencer
ifneq ($(filter $(RFL_UNIT),$(RFL_PIN_LIMITED)),)
export CORE_UTILIZATION     = 20
endif

# SOVA collector: 510 cells beside a 33.6 um tall register file, which a
# core at 40 % utilization cannot hold
ifeq ($(RFL_UNIT),rfl_sova_collect)
export CORE_UTILIZATION     = 20
endif

# SOVA dispatcher: flops feed the ring register files directly, against a
# 50 ps macro hold time. Repair to 20 ps of hold margin, because the routed
# parasitics took 8 ps more than the estimate that the repair works from.
ifeq ($(RFL_UNIT),rfl_sova_dispatch)
export HOLD_SLACK_MARGIN    = 20
endif

# Output buffer: nine RAMs 166.6 um tall. At a 2 um halo the macro placer
# packs them into one row with 4 um gaps, which the 2 um row halo leaves
# without rows, and the buffers on the long RAM pin wires then land in a gap
# and cannot be legalized (DPL-0036). A 5 um halo keeps 6 um of rows in every
# gap, and the core is sized to the row of RAMs with their halos. Repair to
# 40 ps of hold margin, because the routed tree at the BC corner left an
# output 25 ps short of the hold that the repair had met on its estimate.
ifeq ($(RFL_UNIT),rfl_outbuf)
export MACRO_PLACE_HALO     = 5 5
export CORE_UTILIZATION     = 50
export CORE_ASPECT_RATIO    = 0.65
export HOLD_SLACK_MARGIN    = 40
endif
