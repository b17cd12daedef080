# The reset reaches every register and has no buffer tree until the resizer
# builds one after global placement. Its recovery and removal paths are cut
# until then, so that synthesis and the floorplan's timing repair work on data
# paths only. From global placement on they are timed in full.
set_false_path -from [get_ports rst_n]
