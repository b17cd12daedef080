# Synthesis as in synth.tcl, then the worst path into each scheduler endpoint group
# Arguments as for synth.tcl; the paths go to OUTDIR/TOP.groups.rpt
source tools/synth.tcl

set report $outdir/$top.groups.rpt
file delete -force $report

proc note {path text} {
  set handle [open $path a]
  puts $handle $text
  close $handle
}

foreach {group patterns} {
  grant {*garb_uc_q*/D *garb_mc_q*/D *garb_hold_q*/D}
  accept {*aarb_acc_*/D}
  snapshot {*tile_uc_*/D *tile_hc_*/D *garb_el_*/D *garb_hc_*/D *garb_mc1_*/D *garb_use_hc_q*/D}
  request {*tile_pend_q*/D *tile_left_q*/D *tile_slot*/D}
  array {xpt_*/D}
} {
  set pins {}
  foreach pattern $patterns { lappend pins {*}[get_pins -hierarchical $pattern] }
  if {[llength $pins] == 0} continue
  note $report "== $group"
  report_checks -to $pins -path_count 1 >> $report
  note $report "== $group from registers"
  report_checks -from [get_pins -hierarchical */CLK] -to $pins -path_count 1 >> $report
}
