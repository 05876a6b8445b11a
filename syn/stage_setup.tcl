# Timer settings for every stage of the layout, read as each stage loads the design
if {[file exists $::env(PLATFORM_DIR)/liberty_suppressions.tcl]} {
  source $::env(PLATFORM_DIR)/liberty_suppressions.tcl
}

# The constraints switch on the flops' clear and preset arcs (Reset there),
# but the copies of the constraints that the flow writes after each stage
# keep no variables, so every stage switches them on again here.
set ::sta_preset_clear_arcs_enabled 1
