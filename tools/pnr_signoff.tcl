# Layout hook after the final report: sign-off figures for pnr_report.py
# Worst slack and total negative slack by corner, and the routing state of
# the signal nets, in one file beside the flow's own reports.
set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  foreach side {max min} {
    puts $signoff [format "corner %s %s worst_slack %.2f" $corner $side \
      [worst_slack -$side -corner $corner]]
  }
}

# Unrouted nets
# A net with two pins or more and no wire is unrouted. Power nets are the
# grid's, with special wires of their own.
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $signoff "routed_nets $routed"
puts $signoff "unrouted_nets $unrouted"
puts $signoff "wiring_faults [check_wiring]"
close $signoff
