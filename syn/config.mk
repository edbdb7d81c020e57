# OpenROAD-flow-scripts design config for Lubango-DPD on ASAP7
#
# The Makefile targets synth and pnr set LBG_TOP, LBG_SOURCES (written by syn/prepare.py from
# a .f list) and WORK_HOME.

LBG_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
LBG_TOP ?= lbg_top
include $(LBG_SOURCES)

export PLATFORM = asap7
export DESIGN_NAME = $(LBG_TOP)
export DESIGN_NICKNAME = lbg
export SDC_FILE = $(abspath $(LBG_SYN_DIR)constraint.sdc)

# Frontend and synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
# Instance caching lets slang emit one module per distinct body, so the 16 CPGs of a chain
# and the chains themselves are synthesized once instead of once per instance.
export SYNTH_SLANG_ARGS = --disable-instance-caching=false
export ADDER_MAP_FILE :=

# The reciprocal seed tables (512 x 15) and the Farrow phase table (64 x 16 taps of 18 bits,
# 15,552 bits after Yosys drops its constant bits) are constant ROMs that Yosys infers as
# memories but maps to logic, so the memory limit is raised above them. Every RAM of 4096 bits
# or more is a macro behind the wrapper.
export SYNTH_MEMORY_MAX_BITS = 16384

# Macros behind lbg_ram_1rw and lbg_ram_1r1w
LBG_MACROS = fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 fakeregfile_64x64 \
	fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(LBG_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LBG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for synthesis and repair, fast corner for hold. The macro libraries have a
# single corner, so both corners use the same macro timing.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Hold repair aims at 15 ps rather than zero, because lbg_solver_issue missed hold at the fast
# corner by 2.7 ps on a flop that drives a macro pin directly. The margin only makes repair
# stricter.
export HOLD_SLACK_MARGIN = 15

# The hold repair after the clock tree and after global routing may add more buffers than the
# flow's default allows, for the early edges of the input ports
export PRE_CTS_TCL = $(abspath $(LBG_SYN_DIR)hold_repair.tcl)
export PRE_GLOBAL_ROUTE_TCL = $(abspath $(LBG_SYN_DIR)hold_repair.tcl)
