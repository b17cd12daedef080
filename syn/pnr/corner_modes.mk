# Steps of the flow that start with corner_modes.tcl, shared by every config
PNR_MODE_STEPS = IO_PLACEMENT GLOBAL_PLACE RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS \
  GLOBAL_ROUTE DETAIL_ROUTE FILLCELL DENSITY_FILL FINAL_REPORT
$(foreach step,$(PNR_MODE_STEPS),$(eval export PRE_$(step)_TCL = $(PNR_SETUP_DIR)/corner_modes.tcl))
