foreach library $::env(JM_LIBERTY) {
  read_liberty $library
}
read_verilog $::env(JM_NETLIST)
link_design $::env(JM_DESIGN)
read_sdc $::env(JM_SDC)

# resets are unbuffered before placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

set report [open $::env(JM_REPORT) w]
set paths [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  puts $report "paths 0"
} else {
  set path [lindex $paths 0]
  puts $report "paths [llength $paths]"
  puts $report "slack_ps [get_property $path slack]"
  puts $report "startpoint [get_full_name [get_property $path startpoint]]"
  puts $report "endpoint [get_full_name [get_property $path endpoint]]"
}

# leaf cells and their area, blocks read as timing models counted apart
set blocks {}
if {[info exists ::env(JM_BLOCKS)]} {
  set blocks $::env(JM_BLOCKS)
}
set cells 0
set area 0.0
array set block_count {}
foreach instance [get_cells -hierarchical *] {
  if {[get_property $instance is_hierarchical]} {
    continue
  }
  set lib_cell [get_property $instance liberty_cell]
  set name [get_property $lib_cell name]
  if {[lsearch -exact $blocks $name] >= 0} {
    incr block_count($name)
    continue
  }
  incr cells
  set area [expr {$area + [get_property $lib_cell area]}]
}
puts $report "cells $cells"
puts $report "area_um2 $area"
foreach name $blocks {
  if {[info exists block_count($name)]} {
    puts $report "block $name $block_count($name)"
  }
}

# worst path into each top-level instance
if {[llength $blocks] > 0} {
  array set seen {}
  foreach path [find_timing_paths -path_delay max -group_path_count 20000 -endpoint_path_count 1 \
      -sort_by_slack] {
    set endpoint [get_full_name [get_property $path endpoint]]
    set instance [lindex [split $endpoint /] 0]
    if {[info exists seen($instance)]} {
      continue
    }
    set seen($instance) 1
    puts $report "region $instance [get_property $path slack]\
      [get_full_name [get_property $path startpoint]] $endpoint"
  }
}
close $report

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1 \
  > $::env(JM_PATHS)
report_tns >> $::env(JM_PATHS)

if {[info exists ::env(JM_MODEL)] && $::env(JM_MODEL) ne ""} {
  write_timing_model -library_name $::env(JM_DESIGN)_model $::env(JM_MODEL)
}
