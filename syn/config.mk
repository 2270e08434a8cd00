# OpenROAD flow settings shared by every synthesis and layout build of the block.
# Set MXU_UNIT (a module name), MXU_PARAMS (top parameters as name value pairs) and
# MXU_BUILD (the build name) before including; syn/flow.mk does this.
MXU_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MXU_UNIT ?= mxu_top
MXU_PARAMS ?= ROWS 8
MXU_BUILD ?= $(MXU_UNIT)

export PLATFORM = asap7
export DESIGN_NAME = $(MXU_UNIT)
export DESIGN_NICKNAME = $(MXU_BUILD)
export VERILOG_FILES = $(shell $(MXU_ROOT)/syn/files.sh $(MXU_UNIT))
export VERILOG_INCLUDE_DIRS = $(MXU_ROOT)/rtl/common
export VERILOG_DEFINES = -DMXU_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(MXU_PARAMS)
export SDC_FILE = $(MXU_ROOT)/syn/mxu.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x128.lef $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# repair targets above zero slack, because the extracted parasitics of the routed
# design come out worse than the estimates the repairs work from
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 10
