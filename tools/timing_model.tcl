# Liberty model of a synthesized unit, for its parent's synthesis
source tools/libs.tcl
set top $::env(MODEL_TOP)

foreach file [concat $lib_files $::env(MODEL_INNER)] {
  read_liberty $file
}
read_verilog $::env(MODEL_NETLIST)
link_design $top
read_sdc syn/sxb.sdc
write_timing_model -library_name ${top}_model -cell_name $top $::env(MODEL_LIB)
