set top $::env(DESIGN_NAME)

# the flow runs Yosys at -v 3, which hides log, so the cut goes to its own report too.
# The flow sources this file inside a procedure, so the report is a global
set ::jm_cut_report [open $::env(REPORTS_DIR)/synth_cut.txt w]

proc note {text} {
  puts $::jm_cut_report $text
  yosys log -stdout "cut: $text"
}

proc select_list {args} {
  return [yosys tee -q -s result.string select -list {*}$args]
}

# slang names every instance's module after its path (jm_fifo$jm_dma.u_cmd_queue),
# so a module is found under its own name and under the names derived from it
proc instances_of {top module} {
  return [select_list $top/t:$module $top/t:$module\$*]
}

set ports_before [select_list $top/x:*]
set cut_cells {}
foreach module $::env(JM_CUT) {
  set cells [instances_of $top $module]
  if {[llength $cells] == 0} {
    error "cut: $module is not a direct child of $top"
  }
  foreach cell $cells {
    set name [lindex [split $cell /] end]
    note "removed $name $module"
    lappend cut_cells $name
  }
}

# the new ports take the instance name, which must be a plain identifier for the
# netlist, the SDC and the DEF, so generate indices and dots become underscores
yosys cd $top
set exposed {}
foreach cell $cut_cells {
  set plain [string map {[ _ ] "" . _} $cell]
  if {$plain ne $cell} {
    if {[llength [select_list w:$plain c:$plain]] > 0} {
      error "cut: $plain already exists in $top"
    }
    yosys rename $cell $plain
  }
  lappend exposed c:$plain
}
yosys expose -evert -sep __ {*}$exposed
yosys cd ..

# a removed child takes the clock from the tree of the design, so its clk is not made a
# port of the row. As an output it would be timed as data against clk
foreach port [select_list $top/o:*__clk] {
  note "clock $port"
  yosys delete $port
}

foreach module $::env(JM_CUT) {
  if {[llength [instances_of $top $module]] > 0} {
    error "cut: $module is still instantiated in $top"
  }
}
set ports_after [select_list $top/x:*]
note "ports [llength $ports_before] [llength $ports_after]"
foreach port $ports_after {
  if {[lsearch -exact $ports_before $port] < 0} {
    note "port $port"
  }
}
foreach port $ports_before {
  if {[lsearch -exact $ports_after $port] < 0} {
    error "cut: port $port of $top was lost"
  }
}

close $::jm_cut_report

if {$::env(JM_KEEP_UNITS) == 1} {
  source [file dirname [info script]]/keep_units.tcl
}
