# =============================================================================
# ow_fmap_macros.tcl  Macro placement of ow_fmap
# =============================================================================

# The pins of every macro lie on M4 along one side edge. The macros stand in
# four columns, one at each side of the core and two back to back at its
# center, and each column turns its pins towards open rows. The center
# columns end short of the top and bottom of the core, so that the two halves
# of the core are joined below M5 there.

set update   {u_bitmap.u_update_ram.g_macro.g_row\[%d\].g_column\[0\].u_tile}
set register {u_bitmap.u_register_ram.g_macro.g_row\[%d\].g_column\[0\].u_tile}
set log      {u_log.g_bank\[%d\].u_ram.g_macro.g_row\[0\].g_column\[0\].g_64x256.u_tile}

proc place_column {pattern indices x bottoms orientation} {
  foreach index $indices bottom $bottoms {
    place_macro -macro_name [format $pattern $index] -location [list $x $bottom] \
      -orientation $orientation
  }
}

# Side columns
# Six bitmap tiles a side, pitched at 36 um.
set side_rows {4.32 40.32 76.32 112.32 148.32 184.32}

place_column $update   {0 1 2 3 4 5}   2.16 $side_rows MY
place_column $register {0 1 2 3 4 5} 179.56 $side_rows R0

# Center columns
# Two log banks under two bitmap tiles, each column 1.08 um from the center
# line at x 95.04.
place_column $log      {0 1}  60.71 {31.344 80.544}   R0
place_column $update   {6 7}  85.60 {129.744 165.744} R0
place_column $log      {2 3}  96.12 {31.344 80.544}   MY
place_column $register {6 7}  96.12 {129.744 165.744} MY
