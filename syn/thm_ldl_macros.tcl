# ============================================================================
# thm_ldl_macros.tcl : bank placement of the LDL unit
# ============================================================================
# The eight covariance banks stand in two columns with their pins facing
# east. A bank whose pin edge lay at x = 21.04 um left router faults at
# its pins beside the bank's own power straps, so no bank is placed in the
# column at x = 12.68 um.

set banks {
  {0 0 23.177 223.008 MY}
  {0 1 2.187 223.008 MY}
  {0 2 23.177 189.120 MY}
  {0 3 2.187 189.120 MY}
  {1 0 23.177 155.208 MY}
  {1 1 2.187 155.208 R180}
  {1 2 2.187 86.952 R180}
  {1 3 2.187 121.320 R180}
}

foreach bank $banks {
  lassign $bank context index x y orientation
  set name "u_cov.g_ctx\\\[$context\\\].u_ctx.g_bank\\\[$index\\\].u_bank.g_macro.g_column\\\[0\\\].g_row\\\[0\\\].g_128x64.u_macro"
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
}
