# Timing constraints of bth_top, in picoseconds

set clock_period 2777
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
# Every port faces a register outside the bridge, whose path takes a fifth of
# the cycle at most and 40 ps at least, so hold is checked at the ports too.
set port_max_delay [expr {0.2 * $clock_period}]
set port_min_delay 40
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_max_delay -clock clk $data_inputs
set_input_delay -min $port_min_delay -clock clk $data_inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $port_min_delay -clock clk [all_outputs]

# Reset
# rst_n is asserted asynchronously and released through the reset
# synchronizer, so no path from the port is timed. Recovery and removal behind
# the synchronizer stay timed.
set_false_path -from [get_ports rst_n]
