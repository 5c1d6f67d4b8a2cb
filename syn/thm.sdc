# ============================================================================
# thm.sdc : clock and port timing of Thyme-MMSE
# ============================================================================

# Clock
set clock_period 2543
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
set input_max  [expr {0.40 * $clock_period}]
set input_min  [expr {0.02 * $clock_period}]
set output_max [expr {0.40 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

# Data ports
# The reset is left untimed before placement, because it is unbuffered
# until the layout tool builds its tree.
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
