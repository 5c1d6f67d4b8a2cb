# ============================================================================
# thm.sdc : clock and port timing of Thyme-MMSE
# ============================================================================

# Clock
# Hold takes a smaller uncertainty than setup, because launch and capture
# share one edge, so cycle jitter does not apply. Its 20 ps cover variation
# of the built tree, whose skew the layout times itself.
set clock_period 2543
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# Port budgets
set input_max  [expr {0.40 * $clock_period}]
set input_min  [expr {0.02 * $clock_period}]
set output_max [expr {0.40 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

# Data ports
set data_inputs {}
foreach port [get_ports *] {
    set name [get_name $port]
    if {[get_property $port direction] eq "input" && $name ne "clk" && $name ne "rst_n"} {
        lappend data_inputs $port
    }
}
set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Reset
# The reset stays untimed until placement has buffered its fan-out, because
# a single unbuffered net to every register would misguide synthesis and
# placement. The layout sets thm_time_reset and reads this file again
# before the clock tree, so the routed design times the reset in full.
if {[info exists ::thm_time_reset] && $::thm_time_reset} {
    set_input_delay -max $input_max -clock clk [get_ports rst_n]
    set_input_delay -min $input_min -clock clk [get_ports rst_n]
}
