# ASAP7 RVT cells and fakeram macros at the slow corner
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros {fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28}

# Cells first, macros last: the first library sets the time unit
set lib_files {}
foreach name {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend lib_files $lib_dir/asap7sc7p5t_$name
}
foreach macro $macros {
  lappend lib_files $lib_dir/$macro.lib
}
