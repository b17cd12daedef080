# Synthesis of one unit at the slow corner
# Arguments: top, file list, output folder, threads, then name=value parameters
lassign $argv top filelist outdir threads
set params [lrange $argv 4 end]

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros {fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28}

# File list, with nested lists and include folders
proc read_list {path files_var incdirs_var} {
  upvar $files_var files
  upvar $incdirs_var incdirs
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} continue
    if {[regexp {^\+incdir\+(.*)$} $line -> dir]} {
      lappend incdirs {*}[split [string trimright $dir +] +]
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_list $nested files incdirs
    } else {
      lappend files $line
    }
  }
  close $handle
}

set files {}
set incdirs {}
read_list $filelist files incdirs
lappend files syn/fakeram7_blackbox.v

# Cells first, macros last: the first library sets the time unit
read_liberty [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# Registers keep their written polarity, for equivalence checking
set_design_rules -same_polarity

set options [list -top $top]
foreach dir $incdirs { lappend options -include $dir }
foreach param $params { lappend options -parameter $param }
foreach macro $macros { lappend options -blackbox $macro }
read_rtl {*}$options {*}$files

read_sdc syn/sxb.sdc
synthesize

write_netlist $outdir/$top.v
report_checks -path_count 5 > $outdir/$top.timing.rpt
report_wns > $outdir/$top.wns.rpt
report_tns > $outdir/$top.tns.rpt
report_design_area > $outdir/$top.area.rpt
report_cell_usage > $outdir/$top.cells.rpt
report_memories > $outdir/$top.memories.rpt
