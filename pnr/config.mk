# Lydd-FA unit layout for the OpenROAD flow scripts, ASAP7

LFA_UNIT ?= lfa_icred
LFA_SIZE ?= small

export DESIGN_NAME = $(LFA_UNIT)
export DESIGN_NICKNAME = $(LFA_UNIT)_$(LFA_SIZE)
export PLATFORM = asap7

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0

# Build size
ifeq ($(LFA_SIZE),small)
LFA_SIZE_DEFINE = -DLFA_SMALL
else ifeq ($(LFA_SIZE),tiny)
LFA_SIZE_DEFINE = -DLFA_TINY
else ifeq ($(LFA_SIZE),large)
LFA_SIZE_DEFINE =
else
$(error LFA_SIZE must be small, tiny or large)
endif

# lfa_clk_gate maps onto the library's integrated clock-gate cell, as in synthesis
export VERILOG_DEFINES = -DLFA_ASAP7_CELLS $(LFA_SIZE_DEFINE)

# Area mapping as in make synth, so that the cell counts of both compare
export ABC_AREA = 1

# Expand the root at once, while this file is still the last one read
LFA_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
LFA_ROOT := $(LFA_ROOT)
export LFA_ROOT
export VERILOG_FILES = $(shell sed -e 's|$${LFA_ROOT}|$(LFA_ROOT)|g' -e '/^+incdir/d' $(LFA_ROOT)/rtl/lfa.f)
export VERILOG_INCLUDE_DIRS = $(LFA_ROOT)/rtl/include
export SDC_FILE = $(LFA_ROOT)/pnr/constraints.sdc

LFA_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
	fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(LFA_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LFA_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Slow corner for the flow's own repair, both corners in the reports
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Slack at each corner, before and after the clock tree and after routing
export PRE_CTS_TCL = $(LFA_ROOT)/pnr/hooks/3_place.tcl
export POST_CTS_TCL = $(LFA_ROOT)/pnr/hooks/4_cts.tcl
export POST_FINAL_REPORT_TCL = $(LFA_ROOT)/pnr/hooks/6_final.tcl
