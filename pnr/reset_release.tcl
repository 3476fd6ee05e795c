# time reset release once the clock tree step has buffered the resets
set ::sta_recovery_removal_checks_enabled 1
