# OpenROAD flow configuration for Arberth-ME on ASAP7

AME_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
AME_FILE_LIST ?= $(AME_ROOT)/rtl/ame_default.f
AME_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28

export PLATFORM = asap7
export DESIGN_NAME ?= ame_top
export DESIGN_NICKNAME ?= arberth_me

# Sources
# A build list may name one nested list with -f and defines with +define+.
# The macro models are blackboxed by the flow because their names match the
# macro libraries, so they only give the frontend the port lists.
AME_LISTS := $(AME_FILE_LIST) $(addprefix $(AME_ROOT)/,$(shell sed -n 's/^-f //p' $(AME_FILE_LIST)))
export VERILOG_FILES = $(addprefix $(AME_ROOT)/,$(shell grep -hE '^[^+/#-].*\.s?v$$' $(AME_LISTS))) \
  $(wildcard $(AME_ROOT)/rtl/fakeram/fakeram7_*.sv)
export VERILOG_INCLUDE_DIRS = $(AME_ROOT)/rtl
export VERILOG_DEFINES = -D AME_SYNTH_MACROS -D SYNTHESIS \
  $(addprefix -D ,$(shell sed -n 's/^+define+//p' $(AME_LISTS)))
export SDC_FILE = $(AME_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Units kept as hierarchy for unit-by-unit layout, named by module. Everything
# below a unit is flattened into it, and no other module is kept by size.
export AME_UNITS ?= ame_regs ame_ingress ame_sequencer ame_session ame_book ame_report \
  ame_egress ame_journal ame_order_map ame_order_store ame_level_index ame_trading_ctrl ame_match
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
export SYNTH_CANONICALIZE_TCL = $(AME_ROOT)/syn/keep_units.tcl

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
export ADDITIONAL_LEFS = $(foreach macro,$(AME_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AME_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

export NUM_CORES := $(shell nproc)
