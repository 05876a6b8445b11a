# Paths from rst_n to the top's valid and ready outputs in one netlist, under
# the constraints as given: timed with their worst slack, or not timed.
# RESET_ARCS names the script that times the clears (reset_arcs.tcl), and
# SPEF_FILE adds the parasitics of a routed netlist.
foreach liberty $::env(LIBERTY_FILES) {
  read_liberty $liberty
}
read_verilog $::env(NETLIST)
link_design $::env(UNIT)
read_sdc $::env(SDC_FILE)
if {[info exists ::env(RESET_ARCS)] && $::env(RESET_ARCS) ne ""} {
  source $::env(RESET_ARCS)
}
if {[info exists ::env(SPEF_FILE)]} {
  read_spef $::env(SPEF_FILE)
}

set report [open $::env(OUT_FILE) w]
puts $report "clear and preset arcs timed: $::sta_preset_clear_arcs_enabled"
set reset [get_ports rst_n]
array set buses {}
foreach port [all_outputs] {
  regsub {\[.*$} [get_full_name $port] {} signal
  lappend buses($signal) $port
}
set untimed 0
foreach signal [lsort [array names buses]] {
  # Valids, readies, credits and the interrupt towards the system. The
  # memory master is reset together with the bridge.
  if {![string match bth_* $signal] || [string match bth_gmem_* $signal]} {
    continue
  }
  if {![regexp {(valid|ready|credit|irq)$} $signal]} {
    continue
  }
  set paths [find_timing_paths -from $reset -to $buses($signal) -path_delay max -group_path_count 1]
  if {[llength $paths] == 0} {
    puts $report [format "%-24s not timed" $signal]
    incr untimed
  } else {
    set worst [lindex $paths 0]
    puts $report [format "%-24s timed, worst slack %9.1f ps" $signal [get_property $worst slack]]
  }
}
puts $report "outputs not timed from rst_n: $untimed"
close $report
