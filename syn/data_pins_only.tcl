# Before the reset net is buffered, time data pins only
set ::sta_recovery_removal_checks_enabled 0
set ::sta_preset_clear_arcs_enabled 0
