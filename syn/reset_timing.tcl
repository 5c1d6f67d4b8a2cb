# ============================================================================
# reset_timing.tcl : port timing on the clock tree, reset included
# ============================================================================

# The port delays of the first reading are removed first, so that none of
# them stays beside the new ones, which have another reference.
unset_input_delay [all_inputs]
unset_output_delay [all_outputs]
set ::thm_clock_tree 1
read_sdc [file join [file dirname [info script]] thm.sdc]
