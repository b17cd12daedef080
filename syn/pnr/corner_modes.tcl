# Hook of the steps after the floorplan: one timing mode per corner
#
# A virtual clock has one latency in a mode. With both corners in one mode,
# the port clock took the soonest arrival at BC and the latest at WC, so the
# repairs padded every output for hold at BC against the WC tree and timed
# its setup at WC against the BC tree. Each mode here holds the step's own
# constraints and one corner, and the port clock of each follows that
# corner's tree, as it does in the final report.
set modes_dir $::env(OBJECTS_DIR)/corner_modes
file mkdir $modes_dir
set wc_sdc $modes_dir/wc.sdc
set bc_sdc $modes_dir/bc.sdc
write_sdc -no_timestamp $wc_sdc
source [file join [file dirname [info script]] bc_sdc.tcl]
write_bc_sdc $wc_sdc $bc_sdc

read_sdc -mode WC $wc_sdc
define_scene WC -mode WC -liberty $::env(LIB_FILES)

# The macros have one library for both corners, read with the WC set
foreach lib $::env(BC_LIB_FILES) {
  if {[lsearch -exact $::env(LIB_FILES) $lib] < 0} {
    read_liberty $lib
  }
}
read_sdc -mode BC $bc_sdc
define_scene BC -mode BC -liberty $::env(BC_LIB_FILES)

# Later commands of the step, write_sdc among them, work on WC. The flow's
# own reports name a scene per corner from CORNERS, which is left unset so
# that the libraries are read without corners.
set_mode WC
set ::env(CORNERS) {WC BC}
