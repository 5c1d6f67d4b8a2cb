# ============================================================================
# reset_timing.tcl : reset timing once placement has buffered it
# ============================================================================

# Read the constraints again with the reset timed, before the clock tree and
# its timing repair
set ::thm_time_reset 1
read_sdc [file join [file dirname [info script]] thm.sdc]
