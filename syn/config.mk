# Lydd-FA large build for the OpenROAD flow scripts, ASAP7

include $(dir $(lastword $(MAKEFILE_LIST)))asap7.mk

export DESIGN_NAME = lfa_top
export DESIGN_NICKNAME = lfa

# FSM extraction is turned off because fsm_extract ran for more than ten minutes on
# the large build without finishing. The state registers stay as written.
export SYNTH_ARGS = -noabc -nofsm
export SDC_FILE = $(LFA_ROOT)/syn/constraints.sdc

export PLACE_DENSITY = 0.55
