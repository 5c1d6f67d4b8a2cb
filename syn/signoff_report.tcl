# ============================================================================
# signoff_report.tcl : routed design figures, DRC and timing by corner
# ============================================================================

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set block [ord::get_db_block]
set fh [open $report_file w]

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# Cells with no signal pin (taps, fillers, decaps) are left out of the count
set dbu [$block getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set macro_masters {}
set area 0.0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set logical 0
    foreach mterm [$master getMTerms] {
        if {[$mterm getSigType] in {SIGNAL CLOCK}} {
            set logical 1
            break
        }
    }
    if {!$logical} {
        continue
    }
    incr cell_count
    if {[$master isBlock]} {
        incr macro_count
        lappend macro_masters [$master getName]
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $fh "== design"
puts $fh "cells $cell_count"
puts $fh [format "area %.1f" $area]
# The RAM macros have clock-to-output arcs too, so they are taken out
set register_count 0
foreach cell [all_registers -cells] {
    if {[get_property $cell ref_name] ni $macro_masters} {
        incr register_count
    }
}
puts $fh "registers $register_count"
puts $fh "macros $macro_count"

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted
set net_count 0
set unrouted 0
foreach net [$block getNets] {
    if {[$net getSigType] ni {SIGNAL CLOCK}} {
        continue
    }
    if {[$net getITermCount] + [$net getBTermCount] < 2} {
        continue
    }
    incr net_count
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts $fh "== routing"
puts $fh "nets $net_count"
puts $fh "unrouted $unrouted"
close $fh

# Design rules of the final layout, fill included
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------
# Worst path, then every failing end, for each corner and side
foreach corner {WC BC} {
    foreach side {max min} {
        set fh [open $report_file a]
        puts $fh "== worst $corner $side"
        close $fh
        report_checks -corner $corner -path_delay $side -group_path_count 1 \
            -format full_clock_expanded -digits 1 -no_line_splits >> $report_file
        set fh [open $report_file a]
        puts $fh "== failing $corner $side"
        close $fh
        report_checks -corner $corner -path_delay $side -slack_max 0 -group_path_count 1000000 \
            -endpoint_path_count 1 -format end -digits 1 -no_line_splits >> $report_file
    }
}
set fh [open $report_file a]
puts $fh "== end"
close $fh
