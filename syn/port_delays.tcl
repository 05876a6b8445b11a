# Port delays of one unit's netlist under the constraints, as the timer
# resolves them, for the boundary check (check_port_budgets.py)
foreach liberty $::env(LIBERTY_FILES) {
  read_liberty $liberty
}
read_verilog $::env(NETLIST)
link_design $::env(UNIT)
read_sdc $::env(SDC_FILE)
write_sdc -no_timestamp $::env(OUT_FILE)
