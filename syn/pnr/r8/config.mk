# Whole subsystem at RADIX 8 with 64-cell input and 128-cell reassembly
# buffers. The build has about 790,000 cells, so make pnr lays it out unit by
# unit: PNR_UNIT names the unit and PNR_NETLIST its synthesized netlist, and
# every unit shares this file and the constraints beside it.
# Not PNR_DIR: the top Makefile passes that name down when it is set on
# its command line, and the constraints would then be looked for there
PNR_SETUP_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = r8_$(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SETUP_DIR)/sxb_pnr.sdc

# Slow corner for the flow. From global placement on, every step times WC
# and BC in a mode of its own (corner_modes.tcl), and the final report times
# both corners
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
include $(PNR_SETUP_DIR)/corner_modes.mk

# SRAM macros of the input and reassembly buffers
PNR_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_64x256 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION = 40

# Global placement packs the cells closer than the flow's 0.60, which
# shortens the wires of the multicast admission request in sxb_voq (-17 ps
# at WC at 0.60, +12 ps at 0.70)
export PLACE_DENSITY = 0.70
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Hold is repaired with 20 ps to spare, because the estimate that the repair
# works from reads a few ps more optimistic than the extracted wires
export HOLD_SLACK_MARGIN = 20

# Reset cut from timing while the floorplan repairs, see reset_cut.sdc
export PRE_FLOORPLAN_TCL = $(PNR_SETUP_DIR)/reset_cut.sdc
export POST_FLOORPLAN_TCL = $(PNR_SETUP_DIR)/reset_timed.tcl
