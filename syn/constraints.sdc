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

# Setup: every signal that crosses a boundary, between two units or at the
# top's own ports, settles at one time after the clock edge, given as a share
# of the period. The sender must settle it by then (its output delay is the
# rest of the period) and the receiver has the rest of the period from there
# (its input delay is that time), so the two sides of every boundary add up
# to exactly one period. Most signals settle at half the period. The table
# below moves the signals whose paths run through a unit from an input
# straight to an output, so that each unit on such a path gets a share.
# Hold: every unit keeps its outputs for 20 ps after the clock reaches its
# registers (a negative minimum output delay), so an input changes 20 ps after
# the edge at the earliest. A path from an input straight to an output then
# meets hold with no delay of its own.
set settle_default 0.5
set input_min_delay 20
set output_min_delay -20
set data_inputs [all_inputs -no_clocks]

set_input_delay -max [expr {$settle_default * $clock_period}] {*}$port_clock $data_inputs
set_input_delay -min $input_min_delay {*}$port_clock $data_inputs
set_output_delay -max [expr {(1.0 - $settle_default) * $clock_period}] {*}$port_clock [all_outputs]
set_output_delay -min $output_min_delay {*}$port_clock [all_outputs]

# Settle times that differ from half a period
# A signal on a path that runs through a unit from an input straight to an
# output gets a settle time that leaves each unit on the path its share, and
# so does a signal whose sender or receiver needs more than half a period.
# The shares were set from the port paths of each unit's synthesized netlist.
# At the top's own ports they are those of the interface specification.
set settle_times {
  cfg                     0.12
  xbar_link_lreq          0.15
  xbar_link_lreq_stamp    0.15
  xbar_link_lreq_valid    0.20
  xbar_slice_lreq_room    0.20
  scope_slice_ctl         0.20
  inb_ready               0.25
  link_inb_hcmp_ready     0.25
  scope_slice_inv         0.25
  ctrl_scope_cmd          0.30
  ctrl_scope_cmd_valid    0.30
  link_inb_hreq           0.30
  link_inb_hreq_valid     0.30
  port_xbar_req           0.30
  port_xbar_req_slice     0.30
  port_xbar_req_valid     0.30
  slice_xbar_rsp_valid    0.30
  link_bth_cmp_valid      0.30
  link_ctrl_err           0.30
  link_ctrl_err_valid     0.30
  inb_ctrl_err            0.30
  inb_ctrl_err_valid      0.30
  link_bth_cmp_msg        0.30
  gpu_bth_rready          0.35
  init_done               0.35
  inb_link_hcmp           0.35
  inb_link_hcmp_valid     0.35
  link_xbar_fill          0.35
  link_xbar_fill_valid    0.35
  sop_bth_valid           0.40
  sop_bth_op              0.40
  xbar_port_req_ready     0.40
  xbar_port_rsp           0.40
  xbar_port_rsp_valid     0.40
  xbar_slice_rsp_ready    0.40
  slice_scope_inv_ready   0.45
  link_xbar_lreq_ready    0.55
  bth_link_rd_valid       0.55
  bth_link_rd_msg         0.55
  bth_link_wr_valid       0.55
  bth_link_wr_msg         0.55
  scope_ctrl_cmd_ready    0.55
  slice_scope_inc_valid   0.60
  slice_xbar_lreq_valid   0.60
  slice_xbar_fill_ready   0.60
  xbar_slice_fill         0.60
  xbar_slice_fill_valid   0.60
  bth_apb_prdata          0.65
  bth_apb_pslverr         0.65
  xbar_link_fill_ready    0.72
}

foreach {signal share} $settle_times {
  foreach port [get_ports -quiet $signal] {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max [expr {$share * $clock_period}] {*}$port_clock $port
    } else {
      set_output_delay -max [expr {(1.0 - $share) * $clock_period}] {*}$port_clock $port
    }
  }
}

# Exceptions
# An APB master holds PSEL, PWRITE and PADDR from the setup phase through the
# access phase, and takes PRDATA and PSLVERR at the end of the access phase,
# so those paths have two cycles. PENABLE rises only in the access phase and
# keeps one.
set apb_setup_inputs [get_ports -quiet {apb_bth_psel apb_bth_pwrite apb_bth_paddr*}]
set apb_read_outputs [get_ports -quiet {bth_apb_prdata* bth_apb_pslverr}]
if {[llength $apb_setup_inputs] > 0 && [llength $apb_read_outputs] > 0} {
  set_multicycle_path 2 -setup -from $apb_setup_inputs -to $apb_read_outputs
  set_multicycle_path 1 -hold -from $apb_setup_inputs -to $apb_read_outputs
}

# Every port ties its response ready high, so no path starts there.
set_case_analysis 1 [get_ports -quiet port_xbar_rsp_ready*]

# Port drive and load
# Every input is driven as by the port buffer of the sending unit, and every
# output carries the input buffer of the receiving unit and about 20 um of
# wire (0.17 fF per um).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Reset
# rst_n is asserted synchronously to clk (interface specification, Reset),
# and the reset synchronizer passes its assertion straight to the clears of
# every flop. A
# falling rst_n therefore reaches the outputs through the clears in the same
# cycle, and those paths are timed like data, with recovery and removal. The
# reset net spans the whole unit, so rst_n settles earlier than data. At the
# top the system drives it within a tenth of the period, and the synchronizer
# and the top's wires to the units take another tenth.
set reset_ports [get_ports -quiet rst_n]
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  set reset_settle 0.1
} else {
  set reset_settle 0.2
}
if {[llength $reset_ports] > 0} {
  set_input_delay -max [expr {$reset_settle * $clock_period}] {*}$port_clock $reset_ports
}

# At the top's outputs the valids and readies are timed through the clears.
# Messages and data are not, because they are taken only with a valid or
# ready that is. The memory master is reset together with rst_n, so none of
# its outputs are timed from it. A unit's outputs towards other units end at
# flops that the same reset holds in clear at the next edge, so they are not
# timed from rst_n either.
set reset_untimed_signals {
  bth_link_rd_msg bth_link_wr_msg bth_link_hcmp_msg bth_apb_prdata bth_apb_pslverr
  bth_gpu_rid bth_gpu_rdata bth_gpu_rresp bth_gpu_rlast bth_gpu_bid bth_gpu_bresp
  bth_sop_cmpl
}
if {[llength $reset_ports] > 0} {
  set reset_untimed {}
  foreach port [all_outputs] {
    regsub {\[.*$} [get_full_name $port] {} signal
    if {[lsearch -exact $reset_untimed_signals $signal] >= 0 || [string match bth_gmem_* $signal]
        || ![string match bth_* $signal]} {
      lappend reset_untimed $port
    }
  }
  if {[llength $reset_untimed] > 0} {
    set_false_path -from $reset_ports -to $reset_untimed
  }
}

# The paths through the clears are switched on, and the exceptions that name
# the registers behind them are set, by reset_arcs.tcl beside this file once
# the design is loaded. Synthesis keeps every register that a constraint
# names, so they are not set here.
