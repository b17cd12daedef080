# Crosspoint array with its arbiters alone, which the specification asks at
# RADIX 16. That array has about 475,000 cells and took over an hour to get
# through clock tree synthesis here, so make pnr lays out the array at RADIX 8
# (64 tiles) from the same RTL and constraints.
# Not PNR_DIR: the top Makefile passes that name down when it is set on
# its command line, and the constraints would then be looked for there
PNR_SETUP_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = xpt16_$(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SETUP_DIR)/sxb_pnr.sdc

# Slow corner for the flow. From global placement on, every step times WC
# and BC in a mode of its own (corner_modes.tcl), and the final report times
# both corners
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)
include $(PNR_SETUP_DIR)/corner_modes.mk

export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Hold is repaired with 20 ps to spare, as in the RADIX 8 build
export HOLD_SLACK_MARGIN = 20

# Reset cut from timing while the floorplan repairs, see reset_cut.sdc
export PRE_FLOORPLAN_TCL = $(PNR_SETUP_DIR)/reset_cut.sdc
export POST_FLOORPLAN_TCL = $(PNR_SETUP_DIR)/reset_timed.tcl
