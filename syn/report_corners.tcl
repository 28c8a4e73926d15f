# =============================================================================
# report_corners.tcl : slack by corner and routing status
# =============================================================================

# The final report of the flow gives the worst slack over both corners
# together, so each corner and each side is reported here on its own. The
# report is read by check_pnr.py. The flow runs this file within a procedure,
# so its names are local.
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
close [open $corner_report w]

proc corner_section {path title} {
  set handle [open $path a]
  puts $handle "\n=== $title"
  close $handle
}

# Slack by corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    corner_section $corner_report "$corner $delay worst"
    report_checks -path_delay $delay -corner $corner -format slack_only >> $corner_report

    corner_section $corner_report "$corner $delay path"
    report_checks -path_delay $delay -corner $corner -format full \
      -digits 1 -no_line_splits >> $corner_report

    corner_section $corner_report "$corner $delay failing"
    report_checks -path_delay $delay -corner $corner -slack_max 0 -format end \
      -group_path_count 1000000 -endpoint_path_count 1 -no_line_splits >> $corner_report
  }
}

# Port paths by corner
# The worst path from an input and to an output at each corner and side,
# with the port clock's latency spelt out.
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    corner_section $corner_report "$corner $delay input path"
    report_checks -path_delay $delay -corner $corner -from [get_clocks port_clk] \
      -format full_clock_expanded -digits 1 -no_line_splits >> $corner_report

    corner_section $corner_report "$corner $delay output path"
    report_checks -path_delay $delay -corner $corner -to [get_clocks port_clk] \
      -format full_clock_expanded -digits 1 -no_line_splits >> $corner_report
  }
}

# Clock tree latency by corner
foreach corner $::env(CORNERS) {
  corner_section $corner_report "$corner latency"
  report_clock_latency -clocks clk -scenes $corner -digits 1 >> $corner_report
}

# Hold cells
# Cells added by hold repair carry the name prefix hold. The cell area counts
# logic cells only, without fill and tap cells.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cell_area 0.0
set hold_cells 0
set hold_area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master getType] ne "CORE"} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($micron * $micron)}]
  set cell_area [expr {$cell_area + $area}]
  if {[string match hold* [$instance getName]]} {
    incr hold_cells
    set hold_area [expr {$hold_area + $area}]
  }
}
corner_section $corner_report "hold cells"
set handle [open $corner_report a]
puts $handle "hold cells $hold_cells"
puts $handle [format "hold area %.1f" $hold_area]
puts $handle [format "cell area %.1f" $cell_area]
close $handle

# Routing status
# A signal net with two pins or more and no wire is left unrouted.
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
set wiring_faults [check_wiring]

corner_section $corner_report "routing"
set handle [open $corner_report a]
puts $handle "signal nets $signal_nets"
puts $handle "unrouted nets $unrouted_nets"
puts $handle "wiring faults $wiring_faults"
close $handle
