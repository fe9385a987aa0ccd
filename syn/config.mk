# OpenROAD flow configuration for bnv_top on ASAP7
# BNV_SIZE=full synthesizes the default sizes; BNV_SIZE=reduced is the layout configuration.
BNV_SIZE ?= full
export DESIGN_NAME = bnv_top
export DESIGN_NICKNAME = bnv_$(BNV_SIZE)
export PLATFORM = asap7
export BNV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES = $(shell sed 's|^|$(BNV_ROOT)/|' $(BNV_ROOT)/rtl/bnv.f)
export VERILOG_DEFINES = -DBNV_ASAP7_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SDC_FILE = $(BNV_ROOT)/syn/constraint.sdc
ifeq ($(BNV_SIZE),reduced)
export VERILOG_TOP_PARAMS = NUM_FUNC 4 NUM_POOL 16 NUM_TAG 256
endif

# Memory macros behind the RAM wrappers
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export SYNTH_MEMORY_MAX_BITS = 4096
export ADDER_MAP_FILE :=
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
# Hold repair aims 20 ps past zero, because the repair after global route is timed on estimated
# parasitics and the extracted ones took a fast-corner endpoint 9 ps below zero.
export HOLD_SLACK_MARGIN ?= 20
export PLACE_DENSITY = 0.55
