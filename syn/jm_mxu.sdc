# ASAP7 libraries are in picoseconds, 480 MHz
set clock_period 2080
set input_delay [expr {0.25 * $clock_period}]
set output_delay [expr {0.25 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

set_input_delay $input_delay -clock clk [all_inputs -no_clocks]
set_output_delay $output_delay -clock clk [all_outputs]
