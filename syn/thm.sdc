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

# Reset and clock reference
# Until placement the reset stays untimed, because a single unbuffered net
# to every register would misguide synthesis and placement, and the port
# delays refer to the ideal clock edge. The layout sets thm_clock_tree and
# reads this file again before it builds the tree. The reset is then timed
# as an input. The port delays then refer to the clock pin of one flip-flop
# of the unit, because the neighbouring units' registers share its tree
# latency. Against the ideal edge every input would need the whole tree
# latency as hold padding, and every output would lose it from setup.
set reference {}
if {[info exists ::thm_clock_tree] && $::thm_clock_tree} {
    lappend data_inputs [get_ports rst_n]
    # First flip-flop clock pin that is not on a RAM macro
    foreach pin [all_registers -edge_triggered -clock_pins] {
        if {![string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
            set reference [list -reference_pin $pin]
            break
        }
    }
}
set_input_delay  -max $input_max  -clock clk {*}$reference $data_inputs
set_input_delay  -min $input_min  -clock clk {*}$reference $data_inputs
set_output_delay -max $output_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $output_min -clock clk {*}$reference [all_outputs]
