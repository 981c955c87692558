# Lydd-FA unit layout for the OpenROAD flow scripts, ASAP7

include $(dir $(lastword $(MAKEFILE_LIST)))../syn/asap7.mk

LFA_UNIT ?= lfa_icred
LFA_SIZE ?= small

export DESIGN_NAME = $(LFA_UNIT)
export DESIGN_NICKNAME = $(LFA_UNIT)_$(LFA_SIZE)

export SYNTH_ARGS = -noabc
export SDC_FILE = $(LFA_ROOT)/pnr/constraints.sdc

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
export VERILOG_DEFINES += $(LFA_SIZE_DEFINE)

export PLACE_DENSITY = 0.60

# Slack at each corner, before and after the clock tree and after routing
export PRE_CTS_TCL = $(LFA_ROOT)/pnr/hooks/3_place.tcl
export POST_CTS_TCL = $(LFA_ROOT)/pnr/hooks/4_cts.tcl
export POST_FINAL_REPORT_TCL = $(LFA_ROOT)/pnr/hooks/6_final.tcl
