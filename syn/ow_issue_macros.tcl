# =============================================================================
# ow_issue_macros.tcl : macro placement of ow_issue
# =============================================================================

# The read tracker macro has its signal pins on M4 along one side edge. It
# stands at the left edge of the core, half way up, mirrored so that its pins
# face the open rows, as the side columns of ow_fmap do. Its corner is put
# on the M4 pitch of 48 nm from the die origin.

set tracker {u_read_tracker.g_macro.g_row\[0\].g_column\[0\].u_tile}

set block  [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core   [$block getCoreArea]
set master [[ord::get_db] findMaster fakeregfile_128x64]

set core_left   [expr {double([$core xMin]) / $micron}]
set core_bottom [expr {double([$core yMin]) / $micron}]
set core_height [expr {double([$core dy]) / $micron}]
set height      [expr {double([$master getHeight]) / $micron}]

set pitch  0.048
set bottom [expr {$pitch * round(($core_bottom + ($core_height - $height) / 2.0) / $pitch)}]

place_macro -macro_name $tracker -location [list $core_left $bottom] -orientation MY
