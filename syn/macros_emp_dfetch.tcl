# Macro placement of emp_dfetch (MACRO_PLACEMENT_TCL in syn/config.mk): the
# twelve descriptor RAM macros in two rows of six in the middle of the 30%
# core, so that the pins along every edge reach the core without passing a
# macro. The coordinates are in microns, on the placement site and row grid.
for {set col 0} {$col < 12} {incr col} {
  set x [expr {34.56 + 12.96 * ($col % 6)}]
  set y [expr {$col < 6 ? 45.36 : 75.60}]
  place_macro -macro_name "u_desc_ram.g_macro.g_row\\\[0\\\].g_col\\\[$col\\\].g_32x46.u_macro" \
    -location [list $x $y] -orientation R0
}
