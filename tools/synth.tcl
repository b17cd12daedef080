# Synthesis of one block at the slow corner
lassign $argv top filelist outdir threads
set params {}
set keep_modules {}
set models {}
set units {}
set groups {}
foreach {option value} [lrange $argv 4 end] {
  switch -- $option {
    -param { lappend params $value }
    -keep { lappend keep_modules $value }
    -model { lappend models {*}[split $value =] }
    -unit { lappend units {*}[split $value =] }
    -group { lappend groups {*}[split $value =] }
    default { error "unknown option $option" }
  }
}

source tools/libs.tcl
set path_count 20
set pair_count 100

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

foreach file $lib_files {
  read_liberty $file
}

# Units synthesized on their own stand in as timed black boxes
foreach {module model} $models {
  read_liberty $model
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# Registers keep their written polarity, for equivalence checking
set_design_rules -same_polarity

# Modules built once for all their places; the parent is timed flat
if {[llength $keep_modules] > 0} {
  set_keep_hierarchy -ports {*}$keep_modules
}

set options [list -top $top]
foreach dir $incdirs { lappend options -include $dir }
foreach param $params { lappend options -parameter $param }
foreach macro $macros { lappend options -blackbox $macro }
foreach {module model} $models { lappend options -blackbox $module }
read_rtl {*}$options {*}$files

read_sdc syn/sxb.sdc
synthesize

# Netlist and whole-design reports
write_netlist $outdir/$top.v
report_results > $outdir/$top.results.rpt
report_cell_usage > $outdir/$top.cells.rpt
report_estimate -path_count 4 > $outdir/$top.estimate.rpt
report_checks -path_count $path_count > $outdir/$top.timing.rpt
report_checks -slack_max 0 -path_count 10000000 -format end > $outdir/$top.failing_ends.rpt
report_memories > $outdir/$top.memories.rpt

# Cells by unit, from the flat view that queries see after synthesis
set registers [all_registers -cells]
proc matches_any {globs name} {
  foreach glob [split $globs ,] {
    if {$glob ne "" && [string match $glob $name]} { return 1 }
  }
  return 0
}
proc matching {cells pattern} {
  lassign [split $pattern !] include exclude
  set found {}
  foreach cell $cells {
    set name [get_full_name $cell]
    if {[matches_any $include $name] && ![matches_any $exclude $name]} {
      lappend found $cell
    }
  }
  return $found
}

# Worst register-to-register path and counts of each unit
set index 0
foreach {name pattern} $units {
  set unit_registers [matching $registers $pattern]
  set handle [open $outdir/$top.unit.$name.rpt w]
  puts $handle "unit $name"
  puts $handle "index [incr index]"
  puts $handle "pattern $pattern"

  # The top is counted from the cell report, which is cheaper than a list of
  # every cell here
  if {$name eq $top} {
    puts $handle "cells module"
  } else {
    set unit_cells [matching [get_cells -quiet [split [lindex [split $pattern !] 0] ,]] $pattern]
    puts $handle "cells [llength $unit_cells]"
  }
  puts $handle "registers [llength $unit_registers]"
  close $handle
  if {[llength $unit_registers] > 0} {
    report_checks -from $unit_registers -to $unit_registers -path_count 1 >> $outdir/$top.unit.$name.rpt
  }
}

# Path groups by their end registers, or by the input pins of black boxes
# that stand for units
foreach {name pattern} $groups {
  set group_registers [matching $registers $pattern]
  if {[llength $group_registers] == 0} {
    set group_registers [matching [get_pins -quiet [split [lindex [split $pattern !] 0] ,]] $pattern]
  }
  set handle [open $outdir/$top.group.$name.rpt w]
  puts $handle "group $name"
  puts $handle "index [incr index]"
  puts $handle "pattern $pattern"
  puts $handle "endpoints [llength $group_registers]"
  close $handle
  if {[llength $group_registers] > 0} {
    report_checks -to $group_registers -path_count $path_count >> $outdir/$top.group.$name.rpt
  }
}

# Worst path of each failing pair of registers, bits and instances aside
proc short_name {name} {
  regsub {\$_[A-Za-z0-9_]*?_(?=/|$)} $name {} name
  regsub {/(D|CLK|CK|QN?)$} $name {} name
  regsub -all {\[\d+\]} $name {} name
  return $name
}
set pairs [dict create]
set handle [open $outdir/$top.failing_ends.rpt]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Endpoint (\S+), slack \S+, from (\S+)$} $line -> end start]} {
    set key "[short_name $start] [short_name $end]"
    if {![dict exists $pairs $key] && [dict size $pairs] < $pair_count} {
      dict set pairs $key $end
    }
  }
}
close $handle
set handle [open $outdir/$top.failing.rpt w]
close $handle
dict for {key end} $pairs {
  report_checks -to [list $end] -path_count 1 >> $outdir/$top.failing.rpt
}
