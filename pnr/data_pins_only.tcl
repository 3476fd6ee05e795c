# time data pins only, until the clock tree step buffers the resets
set ::sta_recovery_removal_checks_enabled 0
