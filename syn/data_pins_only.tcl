# Before the reset net is buffered, time data pins only
set sta_recovery_removal_checks_enabled 0
