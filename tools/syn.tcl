# Full-design synthesis of kd_otne at the ASAP7 slow corner, RVT cells and RAM macros

lassign $argv root out threads

source [file join [file dirname [info script]] syn_read.tcl]

kd_read_libraries
kd_read_design $root kd_otne {rst_n presetn}

set_thread_count $threads
read_sdc $root/syn/kd_otne.sdc
synthesize -effort medium

# Reports. Each section starts with a marker line that the make include checks.
proc section {name} {
  puts "KD-SYN-SECTION $name"
}

section results
report_results

section cells
report_cell_usage

section area
report_design_area

section memories
report_memories

section slack_clk
report_checks -to [get_clocks clk] -as_given -format end

section slack_pclk
report_checks -to [get_clocks pclk] -as_given -format end

section worst_paths
report_checks -path_count 10 -as_given -format end

section worst_path_clk
report_checks -to [get_clocks clk] -as_given

section slack_by_unit
foreach unit {u_lrx u_frm u_fdec u_sec_rx u_aes_rx u_ghs_rx u_ohp u_tcm u_tti u_sec_tx u_aes_tx u_ghs_tx u_fenc u_ltx u_mgt} {
  puts "unit $unit"
  report_checks -to [get_pins $unit.*/D] -as_given -format end
}

section failing_paths
if {[worst_slack -max -as_given] < 0} {
  report_checks -path_count 10 -slack_max 0 -as_given
} else {
  puts "no endpoint misses its clock"
}

section crossing_pclk_clk
report_checks -from [get_clocks pclk] -to [get_clocks clk] -as_given -format end

section crossing_clk_pclk
report_checks -from [get_clocks clk] -to [get_clocks pclk] -as_given -format end

section estimate
report_estimate -path_count 4

write_netlist $out/kd_otne.v
section done
