# run by the flow after its final report, with the routed design and its parasitics loaded

proc worst_path {corner delay} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
    -sort_by_slack]
  if {[llength $paths] == 0} {
    return "none"
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return "$slack $start $end"
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# slack per corner, recovery and removal included
foreach corner $::env(CORNERS) {
  puts $report "setup $corner [worst_path $corner max]"
  puts $report "hold $corner [worst_path $corner min]"
}

# the worst paths in full, with the cell of every stage
set paths_file $::env(REPORTS_DIR)/6_corners_paths.rpt
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 3 \
      -fields {slew cap input_pins} -digits 1 >> $paths_file
  }
}

# signal nets without a wire
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets"
puts $report "unrouted $unrouted"

# cells without fillers and taps, macros apart
set cells 0
set macros 0
set area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  switch -glob -- [$master getType] {
    CORE_SPACER - CORE_WELLTAP - ENDCAP* {
      continue
    }
    BLOCK {
      incr macros
    }
    default {
      incr cells
      set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * \
        [ord::dbu_to_microns [$master getHeight]]}]
    }
  }
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "cell_area_um2 [format %.1f $area]"

set die [$block getDieArea]
puts $report "die_um [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]"
close $report
