# ASAP7 settings of the OpenROAD flow shared by make synth and make pnr

# Expand the root at once, while this file is still the last one read
LFA_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
LFA_ROOT := $(LFA_ROOT)
export LFA_ROOT

export PLATFORM = asap7

export SYNTH_HDL_FRONTEND = slang
export SYNTH_HIERARCHICAL = 0
# lfa_clk_gate maps onto the library's integrated clock-gate cell, so that its enable is
# checked against the rising edge like any flop input (clock-gating check), and the
# latch and AND gate are never split apart by mapping or placement.
export VERILOG_DEFINES = -DLFA_ASAP7_CELLS
# ABC maps with the flow's area script. The speed script (five rounds of restructuring
# and mapping) did not finish the flat large build in over an hour, and hierarchical
# synthesis stopped on a Yosys assertion once every module was mapped. OpenSTA times
# the area-mapped netlist at both corners, and the unit layouts use the same mapping so
# that their cell counts compare with those of make synth.
export ABC_AREA = 1

LFA_FILELIST ?= $(LFA_ROOT)/rtl/lfa.f
export VERILOG_FILES = $(shell sed -e 's|$${LFA_ROOT}|$(LFA_ROOT)|g' -e '/^+incdir/d' $(LFA_FILELIST))
export VERILOG_INCLUDE_DIRS = $(LFA_ROOT)/rtl/include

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
