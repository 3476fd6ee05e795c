# Synthesis of one unit for layout, with the stages and reference for equivalence

lassign $argv root out threads top sdc resets

source [file join [file dirname [info script]] syn_read.tcl]

kd_read_libraries
kd_read_design $root $top $resets

set_thread_count $threads

# the shared constraints leave reset release untimed until layout builds its tree
set resets_untimed 1
read_sdc $sdc
synthesize -effort medium -stages $out/stages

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

section worst_paths
report_checks -path_count 10 -as_given -format end

section estimate
report_estimate -path_count 4

write_netlist $out/$top.v
write_reference -findings $out/$top.ref.found $out/$top.ref.v
section done
