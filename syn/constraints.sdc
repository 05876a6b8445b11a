# Timing constraints of bth_top and its units, in picoseconds

set clock_period 2777
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
# A unit's ports face the registers of its neighbours, which hang on the same
# clock tree as the unit's own. The port delays therefore count from the
# clock's arrival at one of the unit's registers (-reference_pin), at each
# corner, and not from the ideal edge at the clk port. From the ideal edge the
# tree's insertion delay (about 380 ps in bth_link) would count against hold
# at every input. Before the tree is built, and in synthesis, the two are the
# same.
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set port_clock [list -clock clk]
if {$port_reference ne ""} {
  lappend port_clock -reference_pin $port_reference
}

# Setup: a neighbour spends at most a fifth of the cycle from its register
# through its own logic and the wire to our input, and leaves us as much from
# our output on.
# Hold: every unit keeps its outputs for 20 ps after the clock reaches its
# registers (a negative minimum output delay), so an input changes 20 ps after
# the edge at the earliest. A path from an input straight to an output then
# meets hold with no delay of its own.
set input_max_delay [expr {0.2 * $clock_period}]
set input_min_delay 20
set output_max_delay [expr {0.2 * $clock_period}]
set output_min_delay -20
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max_delay {*}$port_clock $data_inputs
set_input_delay -min $input_min_delay {*}$port_clock $data_inputs
set_output_delay -max $output_max_delay {*}$port_clock [all_outputs]
set_output_delay -min $output_min_delay {*}$port_clock [all_outputs]

# Reset
# At the top, rst_n is asserted asynchronously and released through the reset
# synchronizer, so no path from the port is timed; recovery and removal behind
# the synchronizer stay timed. A unit's rst_n comes from that synchronizer's
# register, so there it is timed like any other input. Only the top holds the
# synchronizer.
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}
