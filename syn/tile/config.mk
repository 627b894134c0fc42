# Reduced tile: a 4x2 array on four scratchpad banks of one macro each

SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export DESIGN_NAME = dv_pnr_tile
export DESIGN_NICKNAME = dv_pnr_tile
export PLATFORM = asap7

export SDC_FILE = $(SYN_HOME)/constraints.sdc

# Scratchpad macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold margin in ps
# Hold is repaired on estimated wires (after the clock tree and after global
# routing), and the extracted wires of the routed layout take part of the
# margin back. The tile repairs to 45 ps, because with 30 ps the write data
# pins of the macros kept only +17.5 ps at the fast corner.
export HOLD_SLACK_MARGIN = 45

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
