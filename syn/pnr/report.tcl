# Routed figures of one block at the slow and fast corners
set results $::env(PNR_RESULTS)
set out [open $::env(PNR_OUT) w]

# One corner per run gives the port clock that corner's own latency
set corners $::env(PNR_CORNERS)
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(PNR_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb

# The flow names the driving cell by its library at the slow corner, so the
# run of the fast corner alone reads that cell from the fast library
set sdc_file $results/6_final.sdc
source [file join [file dirname [info script]] bc_sdc.tcl]
if {$corners eq {BC}} {
  write_bc_sdc $sdc_file $::env(PNR_OUT).sdc
  set sdc_file $::env(PNR_OUT).sdc
}
read_sdc $sdc_file
set_propagated_clock [all_clocks]
foreach corner $corners {
  read_spef -corner $corner $results/6_final.spef
}

# Cells without fillers, taps and decaps
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && ![$master isEndCap]
            && ![string match TAPCELL* [$master getName]]
            && ![string match DECAP* [$master getName]]} {
    incr cells
  }
}
puts $out "cells $cells"
puts $out "macros $macros"

# Signal nets that join two or more pins, and those of them with wires
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  incr nets
  if {[$net getWire] ne "NULL" && [$net getWire] ne ""} {
    incr routed
  }
}
puts $out "nets $nets"
puts $out "routed $routed"

# Core area and how much of it the cells take
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} continue
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $out [format "core_um2 %.1f" $core_area]
puts $out [format "utilization %.3f" [expr {$cell_area / $core_area}]]

# Slack in ps at each corner
foreach corner [sta::corners] {
  set name [$corner name]
  foreach {kind delay} {setup max hold min} {
    set worst [sta::format_time [sta::worst_slack_scene $corner $delay] 3]
    set total [sta::format_time [sta::total_negative_slack_scene_cmd $corner $delay] 3]
    puts $out "${kind}_wns_$name $worst"
    puts $out "${kind}_tns_$name $total"
  }
}

# Worst paths, for the record
foreach corner $corners {
  set paths $::env(PNR_PATHS).$corner
  report_checks -corner $corner -path_delay max -group_path_count 3 -format end > $paths.setup
  report_checks -corner $corner -path_delay min -group_path_count 3 -format end > $paths.hold
  report_checks -corner $corner -path_delay max -fields {slew cap fanout} >> $paths.setup
  report_checks -corner $corner -path_delay min -fields {slew cap fanout} >> $paths.hold
}
close $out
