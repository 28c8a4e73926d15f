# =============================================================================
# report_corners.tcl  Slack by corner and routing status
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

# Routing status
# A signal net with two pins or more and no wire is left unrouted.
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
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
