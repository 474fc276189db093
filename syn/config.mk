# Linarite-DBA on ASAP7

LR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# the whole block, or one unit for a layout run (LR_DESIGN)
LR_DESIGN ?= lr_top
export DESIGN_NAME = $(LR_DESIGN)
export DESIGN_NICKNAME = $(LR_DESIGN)
ifneq ($(LR_PARAMS),)
export VERILOG_TOP_PARAMS = $(LR_PARAMS)
endif
export PLATFORM = asap7

# sources from the RTL file list
export VERILOG_FILES := $(shell python3 $(LR_ROOT)/scripts/filelist.py rtl/lr_top.f --root $(LR_ROOT) --absolute)
export VERILOG_INCLUDE_DIRS := $(shell python3 $(LR_ROOT)/scripts/filelist.py rtl/lr_top.f --root $(LR_ROOT) --part incdirs --absolute)
export SDC_FILE = $(LR_ROOT)/syn/constraint.sdc
# read the constraints again before clock tree synthesis for the uncertainty of a built tree
export PRE_CTS_TCL = $(SDC_FILE)

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# SRAM and register-file macros, one Liberty view for both corners
LR_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(LR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Spread lr_evq, whose global route overflowed at the default density. Its
# 20 register-file macros fill most of the core, so a halo of 5 um leaves the
# macro placer no tiling.
ifeq ($(LR_DESIGN),lr_evq)
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.45
endif

# Give lr_tln room around its RAMs for the clock buffers, which found no legal
# site beside the macros at the default density and halo. A wider halo leaves
# the macro placer no tiling once the macros and halos fill half the core.
ifeq ($(LR_DESIGN),lr_tln)
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.50
export MACRO_PLACE_HALO = 3 3
endif

# Repair hold on lr_tln to 20 ps over zero. The register-file macros of its
# FIFOs have one Liberty view, so their hold time at the fast corner is that of
# the slow corner, and detailed routing takes a few picoseconds of the slack
# that the repair after global routing leaves.
ifeq ($(LR_DESIGN),lr_tln)
export HOLD_SLACK_MARGIN = 20
endif

# give the 23,048 cells of lr_mon room beside its RAMs, where the legalizer
# found no site for some at the default density and halo
ifeq ($(LR_DESIGN),lr_mon)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
export MACRO_PLACE_HALO = 3 3
endif

# Give lr_map, lr_rpt and lr_asg the floorplan of lr_mon: at the defaults lr_map
# stopped in global routing with congestion at the bottom edge near its pins, and
# the legalizer of lr_rpt and lr_asg found no site for some cells beside their
# RAMs (DPL-0036).
ifneq ($(filter $(LR_DESIGN),lr_map lr_rpt lr_asg),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
export MACRO_PLACE_HALO = 3 3
endif

# Start the rows of lr_map, lr_rpt and lr_asg 3 um from a macro, where its
# halo ends. The platform's 2 um leaves row pieces of 1 to 2 um between the
# macros, and the power grid can drop the M2-M5 vias of such a piece where the
# VSS stripe only touches the end of its rail, leaving its end caps without
# ground (PSM-0069 in the final report).
ifneq ($(filter $(LR_DESIGN),lr_map lr_rpt lr_asg),)
export MACRO_ROWS_HALO_X = 3
endif

export NUM_CORES ?= $(shell nproc)
