# ============================================================================
# synth.tcl : synthesis of one module at the ASAP7 slow corner
# ============================================================================
# Words: file list, top module, output folder, then parameters as NAME=VALUE
lassign $argv file_list top out_dir
set parameters [lrange $argv 3 end]
file mkdir $out_dir

source [file join [file dirname [info script]] read.tcl]
read_sdc syn/thm.sdc
if {[info exists ::env(NUM_CORES)]} {
    set_thread_count $::env(NUM_CORES)
} else {
    set_thread_count 4
}

# The stages and the reference feed the equivalence check of the layout
synthesize -effort medium -goal speed -stages $out_dir/stages
write_reference -findings $out_dir/$top.ref.findings $out_dir/$top.ref.v

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
report_results
report_memories
report_checks -path_count 3 -format end
write_verilog $out_dir/$top.v

# One summary line: unit, cells, area and worst slack
set cells [get_cells -hierarchical *]
set area 0.0
foreach cell $cells {
    set area [expr {$area + [get_property $cell area]}]
}
set slack [worst_slack -max]
if {$slack > 1e29} {
    set slack none
} else {
    set slack [format %.1f $slack]
}
set fh [open $out_dir/summary.txt w]
puts $fh [format "%-10s %8d %12.1f %10s" $top [llength $cells] $area $slack]
close $fh
