# PE with its reduction tree and accumulator

SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export DESIGN_NAME = dv_pe
export DESIGN_NICKNAME = dv_pe
export PLATFORM = asap7

export SDC_FILE = $(SYN_HOME)/constraints.sdc

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold margin in ps
# Hold is repaired on estimated wires (after the clock tree and after global
# routing), and the extracted wires of the routed layout take part of the
# margin back.
export HOLD_SLACK_MARGIN = 30

# Floorplan
export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.65
