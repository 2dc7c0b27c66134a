# OpenROAD-flow-scripts configuration of slx_top at W = 128 with one core.
export PLATFORM = asap7
export DESIGN_NAME = slx_top
export DESIGN_NICKNAME = slx_top

# Taken while this file is being read, because MAKEFILE_LIST grows later.
ifeq ($(origin SLX_ROOT),undefined)
SLX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
export SLX_ROOT
export VERILOG_FILES := $(shell cd $(SLX_ROOT) && sed -n 's|^\(rtl/.*\.sv\)$$|$(SLX_ROOT)/\1|p' rtl/common.f rtl/core.f rtl/top.f)
export VERILOG_INCLUDE_DIRS = $(SLX_ROOT)/rtl/common
export VERILOG_TOP_PARAMS = W 128 NUM_CORES 1
export SDC_FILE = $(SLX_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
