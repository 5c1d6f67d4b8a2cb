# ============================================================================
# thm_sub_macros.tcl : bank placement of array B
# ============================================================================
# The four Whiten banks stand in two columns whose pins face the channel
# between them. Banks placed by the macro placer left router faults at the
# pins of one bank beside the bank's own power straps, at places that
# changed from run to run, so the banks are placed by hand where no fault
# was seen.

set banks {
  {0 404.297 73.416 R180}
  {1 440.913 73.416 MX}
  {2 440.913 39.384 MX}
  {3 404.297 39.384 R180}
}

foreach bank $banks {
  lassign $bank index x y orientation
  set name "u_whiten.g_bank\\\[$index\\\].u_bank.g_macro.g_column\\\[0\\\].g_row\\\[0\\\].g_128x64.u_macro"
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}
