# ============================================================================
# synth.tcl : synthesis of one module at the ASAP7 slow corner
# ============================================================================
# Words: file list, top module, output folder, then parameters as NAME=VALUE
lassign $argv file_list top out_dir
set parameters [lrange $argv 3 end]
file mkdir $out_dir

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# Standard cells of the slow corner, sequential cells last
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs {}
foreach group {AO INVBUF OA SIMPLE} {
    lappend libs [lindex [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] 0]
}
lappend libs [lindex [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib*] 0]
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# Macros come last because the first library sets the time unit, and theirs
# is the nanosecond. They have one corner only.
set macros {}
set fh [open syn/macros.txt]
foreach line [split [read $fh] "\n"] {
    set name [string trim $line]
    if {$name ne "" && ![string match "#*" $name]} {
        lappend macros $lib_dir/$name.lib
    }
}
close $fh
read_liberty $macros

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set sources {}
set fh [open $file_list]
foreach word [split [read $fh]] {
    if {$word ne "" && ![string match "+*" $word] && ![string match "-*" $word]} {
        lappend sources $word
    }
}
close $fh
set parameter_args {}
foreach parameter $parameters {
    lappend parameter_args -parameter $parameter
}
set_design_rules -same_polarity
read_rtl -top $top -include rtl -define THM_RAM_MACROS=1 {*}$parameter_args $sources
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
