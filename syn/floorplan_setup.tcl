# Before the floorplan: the reset exceptions, then data pins only
source [file join [file dirname [info script]] reset_arcs.tcl]
source [file join [file dirname [info script]] data_pins_only.tcl]
