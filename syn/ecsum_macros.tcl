set bank_path u_align.g_macros.g_bank
set macros [list \
  [list "${bank_path}\\\[0\\\].g_tile\\\[0\\\].g_128x64.u_macro" 2.16] \
  [list "${bank_path}\\\[1\\\].g_tile\\\[0\\\].g_128x64.u_macro" 45.9] \
  [list "${bank_path}\\\[2\\\].g_tile\\\[0\\\].g_64x64.u_macro" 89.64]]

# REGISTER FILES
# Stacked on the left edge of the core with 10 um between them. Mirrored, their pins face the
# core instead of the die edge.
foreach macro $macros {
  lassign $macro name y
  place_macro -macro_name $name -location [list 2.106 $y] -orientation MY
}
