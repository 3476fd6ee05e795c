`verilator_config

// Only the RTL is measured, so the testbenches, models and cover modules get no line or branch
// counters. Their cover properties and covergroups are still counted.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
