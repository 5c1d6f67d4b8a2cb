# ============================================================================
# read.tcl : cells, macros and the RTL or netlist of one module
# ============================================================================
# Expects file_list, top and parameters from the script that sources it, or
# netlist and top for a netlist

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# Standard cells of the slow corner, sequential cells last. The reference
# reads the same cells and macros, so that the macros are the same boxes in
# the reference and in the netlist.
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
if {[info exists netlist]} {
    read_verilog $netlist
} else {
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
}
