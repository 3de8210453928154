# ASAP7 libraries are in picoseconds, 480 MHz
set clock_period 2080

# port budget of the interface specification (Port timing). The minimum input delay is the
# earliest launch at the fast corner, and it stands at both corners because port delays
# cannot be set per corner
set input_delay_max 520
set input_delay_min 100
set output_delay_max 520
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

set_input_delay -max $input_delay_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# the top releases rst_n through its own synchronizer, so the port is asynchronous there.
# Below the top every unit sees the synchronized reset, which is timed like data
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# reset nets are unbuffered until placement, so recovery and removal are left out until
# then. The layout flow rewrites this file with write_sdc after floorplan, which drops
# the setting and times reset from placement on
set ::sta_recovery_removal_checks_enabled 0
