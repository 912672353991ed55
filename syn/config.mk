# OpenROAD flow configuration for Arberth-ME on ASAP7

AME_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
AME_FILE_LIST ?= $(AME_ROOT)/rtl/ame_default.f
AME_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28

export PLATFORM = asap7
export DESIGN_NAME ?= ame_top
export DESIGN_NICKNAME ?= arberth_me

# Sources
# The macro models are blackboxed by the flow because their names match the
# macro libraries, so they only give the frontend the port lists.
export VERILOG_FILES = $(addprefix $(AME_ROOT)/,$(shell grep -E '^[^+/#-].*\.s?v$$' $(AME_FILE_LIST))) \
  $(wildcard $(AME_ROOT)/rtl/fakeram/fakeram7_*.sv)
export VERILOG_INCLUDE_DIRS = $(AME_ROOT)/rtl
export VERILOG_DEFINES = -D AME_SYNTH_MACROS -D SYNTHESIS
export SDC_FILE = $(AME_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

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
