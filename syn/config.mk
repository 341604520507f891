# OpenROAD flow configuration for ASAP7, full design or reduced variants

FMG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= fmg_ofdmrx
export DESIGN_NICKNAME = fmg_ofdmrx

export VERILOG_FILES = $(addprefix $(FMG_ROOT)/,$(shell cat $(FMG_ROOT)/rtl/fmg_ofdmrx.f))
export VERILOG_DEFINES = -D FMG_ASAP7_MACROS
export VERILOG_TOP_PARAMS ?=
export SDC_FILE = $(FMG_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
# A hierarchical run goes through the coarse script twice, and yosys then
# extracts an FSM again from a state register whose first copy is still in
# use (the CFO unit's length64_q4). Both extractions name the old state wire
# the same, and opt_clean crashes with signal 11 on the flop left pointing at
# it. We therefore skip FSM extraction on the second pass.
export SYNTH_ARGS = -noabc $(if $(filter 1,$(SYNTH_HIERARCHICAL)),-nofsm)
export ADDER_MAP_FILE :=
export ABC_CLOCK_PERIOD_IN_PS = 2353

# Tables and flop arrays that stay in logic may pass the flow's 4096-bit
# default. The output buffer's FRAME header slots (4,928 bits) are read in
# parallel, so they stay in flops, and each NCO lane's table has two
# 4,608-bit columns. Every RAM above 4096 bits goes to a macro through
# fmg_ram_sp or fmg_ram_1r1w.
export SYNTH_MEMORY_MAX_BITS ?= 8192

# Macros
FMG_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 \
  fakeram7_64x25 fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 \
  fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(FMG_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FMG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

export NUM_CORES ?= 2
