# Timer settings for every stage of the layout, read as each stage loads the design
if {[file exists $::env(PLATFORM_DIR)/liberty_suppressions.tcl]} {
  source $::env(PLATFORM_DIR)/liberty_suppressions.tcl
}

# The paths through the clears (reset_arcs.tcl) are timed in every stage,
# because the copies of the constraints that the flow writes after each
# stage keep no variables.
set ::sta_preset_clear_arcs_enabled 1
