# Paths through the clears, for the layout and the timing checks
# The timer follows the clear and preset arcs of the flops only when asked.
# This file runs after the constraints, once the design is loaded, and the
# layout carries its exceptions on in the constraints it writes.
set ::sta_preset_clear_arcs_enabled 1
set reset_ports [get_ports -quiet rst_n]

if {[llength $reset_ports] > 0} {
  # What a falling rst_n sends through the clears into the logic is taken
  # only by flops that the same reset holds in clear at the next edge, or by
  # data flops and RAM rows that nothing reads until reset-cleared valid bits
  # are set again.
  # The timer counts the clears among the data pins, and their recovery and
  # removal must stay timed, so they are taken out.
  array set async_pin {}
  set clears {}
  foreach pin [all_registers -async_pins] {
    set async_pin([get_full_name $pin]) 1
    if {![string match u_reset_sync* [get_full_name $pin]]} {
      lappend clears $pin
    }
  }
  set data_pins {}
  set cleared_data {}
  foreach pin [all_registers -data_pins] {
    set name [get_full_name $pin]
    if {![info exists async_pin($name)]} {
      lappend data_pins $pin
      if {![string match u_reset_sync* $name]} {
        lappend cleared_data $pin
      }
    }
  }
  set_false_path -from $reset_ports -to $data_pins

  # The synchronizer's last flop falls only through its own clear, never at
  # a clock edge, and its rise at a clock edge does not pass the clears
  # behind it. Recovery and removal at those clears stay timed.
  set synchronizer [get_cells -quiet u_reset_sync*]
  if {[llength $synchronizer] > 0} {
    set_false_path -from $synchronizer -to $cleared_data
  }

  # The link's valids and the scope-operation ready fall through a gate on
  # rst_n itself, so only that path is timed to them.
  set reset_gated {}
  foreach signal {bth_link_rd_valid bth_link_wr_valid bth_link_hcmp_valid bth_sop_ready} {
    foreach port [get_ports -quiet $signal] {
      lappend reset_gated $port
    }
  }
  if {[llength $reset_gated] > 0 && [llength $clears] > 0} {
    set_false_path -from $reset_ports -through $clears -to $reset_gated
  }
}
