# ============================================================================
# synth.tcl : synthesis of one module at the ASAP7 slow corner
# ============================================================================
# Words: file list, top module, output folder.
lassign $argv file_list top out_dir
file mkdir $out_dir

# Libraries of the slow corner, sequential cells last
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs {}
foreach group {AO INVBUF OA SIMPLE} {
    lappend libs [lindex [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] 0]
}
lappend libs [lindex [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib*] 0]
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# Design
set sources {}
set fh [open $file_list]
foreach word [split [read $fh]] {
    if {$word ne "" && ![string match "+*" $word] && ![string match "-*" $word]} {
        lappend sources $word
    }
}
close $fh
set_design_rules -same_polarity
read_rtl -top $top -include rtl $sources
read_sdc syn/thm.sdc
set_thread_count 8
synthesize -effort medium -goal speed

# Reports
report_design_area
report_worst_slack -max
report_tns -max
report_checks -path_count 3 -format end
write_verilog $out_dir/$top.v
