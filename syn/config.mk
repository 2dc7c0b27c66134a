# DESIGN picks the unit. Every unit is built as slx_top instantiates it at
# W = 128 with one core and eight contexts, except where SLX_W_<unit> says.
DESIGN ?= slx_top

export PLATFORM = asap7
export DESIGN_NAME = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)

# Taken while this file is being read, because MAKEFILE_LIST grows later.
ifeq ($(origin SLX_ROOT),undefined)
SLX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
export SLX_ROOT

# UNIT SIZES
# slx_core at W = 128 is far past the 40,000 cells of a unit, so it runs at
# the smallest build width.
SLX_W_slx_core = 64
SLX_W = $(or $(SLX_W_$(DESIGN)),128)
SLX_PARAMS_slx_regs = W $(SLX_W) NUM_CORES 1 NUM_CTX 8
SLX_PARAMS_slx_ring = W $(SLX_W) NUM_CORES 1 NUM_CTX 8
SLX_PARAMS_slx_dma = NUM_CORES 1
SLX_PARAMS_slx_stage = W $(SLX_W) NUM_CTX 8
SLX_PARAMS_slx_core = W $(SLX_W) NUM_CTX 8
SLX_PARAMS_slx_cpl = W $(SLX_W) NUM_CORES 1 NUM_CTX 8
SLX_PARAMS_slx_key = NUM_CORES 1 NUM_CTX 8
SLX_PARAMS_slx_top = W $(SLX_W) NUM_CORES 1 NUM_CTX 8

# The units of slx_core run one at a time, at the width of slx_core.
SLX_W_slx_seq = $(SLX_W_slx_core)
SLX_W_slx_ctl = $(SLX_W_slx_core)
SLX_W_slx_red = $(SLX_W_slx_core)
SLX_W_slx_dbg = $(SLX_W_slx_core)
SLX_W_slx_cpa = $(SLX_W_slx_core)
SLX_W_slx_chk = $(SLX_W_slx_core)
SLX_PARAMS_slx_seq = W $(SLX_W) NUM_CTX 8
SLX_PARAMS_slx_ctl = W $(SLX_W)
SLX_PARAMS_slx_red = W $(SLX_W)
SLX_PARAMS_slx_dbg = W $(SLX_W)
SLX_PARAMS_slx_cpa = W $(SLX_W)
SLX_PARAMS_slx_chk = W $(SLX_W)
ifeq ($(SLX_PARAMS_$(DESIGN)),)
$(error unknown DESIGN $(DESIGN))
endif

# SOURCES
export VERILOG_FILES := $(shell cd $(SLX_ROOT) && sed -n 's|^\(rtl/.*\.sv\)$$|$(SLX_ROOT)/\1|p' rtl/common.f rtl/core.f rtl/top.f)
export VERILOG_INCLUDE_DIRS = $(SLX_ROOT)/rtl/common
export VERILOG_DEFINES = -DSLX_RAM_MACRO
export VERILOG_TOP_PARAMS = $(SLX_PARAMS_$(DESIGN))
export SDC_FILE = $(SLX_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# MACROS
# Arrays past the 4,096-bit limit become register-file macros (slx_ram_1r1w).
# The macros come with one timing view, used at both corners.
SLX_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(SLX_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SLX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# slx_dma gets a sparser core, because its 2,000 hold buffers crowd the
# inputs of the FIFO storage. At 45% detailed routing still had 1,678
# violations open when it was stopped.
SLX_UTILIZATION_slx_dma = 30
SLX_DENSITY_slx_dma = 0.40
# slx_red left 13,473 violations after the first routing pass at 45%, and
# 12,729 at 30%, most of them end-of-line keep-out on M2.
SLX_UTILIZATION_slx_red = 30
SLX_DENSITY_slx_red = 0.40
# slx_cpa left 3,951 violations after the first routing pass at 45%.
SLX_UTILIZATION_slx_cpa = 30
SLX_DENSITY_slx_cpa = 0.40
# slx_regs had 4,104 violations open after 80 minutes of routing at 45%.
SLX_UTILIZATION_slx_regs = 30
SLX_DENSITY_slx_regs = 0.40
# slx_stage left 4,533 violations after the first routing pass at 45%.
SLX_UTILIZATION_slx_stage = 30
SLX_DENSITY_slx_stage = 0.40
# slx_ring stopped in global routing at 45% after hold repair had added
# 3,120 buffers.
SLX_UTILIZATION_slx_ring = 30
SLX_DENSITY_slx_ring = 0.40
# slx_cpl at 45% still had 8,558 violations open after 1 hour 45 minutes of
# detailed routing.
SLX_UTILIZATION_slx_cpl = 30
SLX_DENSITY_slx_cpl = 0.40
# slx_chk left 7,268 violations after the first routing pass at 45%.
SLX_UTILIZATION_slx_chk = 30
SLX_DENSITY_slx_chk = 0.40
export CORE_UTILIZATION = $(or $(SLX_UTILIZATION_$(DESIGN)),45)
export PLACE_DENSITY = $(or $(SLX_DENSITY_$(DESIGN)),0.55)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CELLS
# The M2 end-of-line markers of the first routing pass fall mostly inside
# these AO and OA cells, whose five or six input pins reach three or four M2
# tracks each on the gate pitch, so their stubs meet end to end. Leaving them
# out cut the routing CPU of slx_ctl from 10.6 to 6.5 minutes at the same
# area. The platform assigns DONT_USE_CELLS after this file is read, so the
# setting is an override that repeats the platform's list.
SLX_DONT_USE = AO221* AO222* AO32* AO33* OA222* OA33*
override DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* $(SLX_DONT_USE)
export DONT_USE_CELLS

# TIMING REPAIR
# Hold is repaired to 5 ps, because detailed routing took up to 2 ps of the
# hold slack left after global routing.
# slx_cpa lost 6.5 ps of hold slack on one input path between global routing
# and the extracted parasitics of the routed design, so it is repaired to 10 ps.
SLX_HOLD_MARGIN_slx_cpa = 10
# slx_ctl ended 1.1 ps short of hold on an input path with the 5 ps margin.
SLX_HOLD_MARGIN_slx_ctl = 10
# slx_regs ended 0.5 ps short of hold at BC on the split RTL with 5 ps.
SLX_HOLD_MARGIN_slx_regs = 10
# slx_cpl ended 0.5 ps short of hold at BC on a result slot input path with
# 5 ps, and only 1.2 ps above zero with 10 ps.
SLX_HOLD_MARGIN_slx_cpl = 15
# slx_key ended 2.2 ps above zero at BC with 5 ps.
SLX_HOLD_MARGIN_slx_key = 10
# slx_seq ended 0.5 ps short of hold at BC with 5 ps, on the RTL with the
# second copy of the substitute flag.
SLX_HOLD_MARGIN_slx_seq = 10
# slx_dma ended 3.4 ps short of hold at BC on a write data input with 5 ps,
# after leaving out the six AO and OA families.
SLX_HOLD_MARGIN_slx_dma = 10
export HOLD_SLACK_MARGIN = $(or $(SLX_HOLD_MARGIN_$(DESIGN)),5)
export PRE_CTS_TCL = $(SLX_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SLX_ROOT)/syn/repair.tcl

# SIGNOFF FIGURES
export POST_FINAL_REPORT_TCL = $(SLX_ROOT)/syn/signoff.tcl
