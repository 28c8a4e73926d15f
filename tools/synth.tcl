# =============================================================================
# synth.tcl  Synthesis of the full design with gatesyn
# =============================================================================

# Arguments: top, file list, SDC, output folder, threads, then Liberty files
# with the macros last.
lassign $argv top filelist sdc output threads
set libraries [lrange $argv 5 end]

# File lists
proc read_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    } elseif {[regexp {^-f\s+(\S+)} $line -> nested]} {
      lappend files {*}[read_list $nested]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# Libraries
# The standard cells come first, because the first Liberty file sets the
# units. Cells the platform bars from use stay barred here.
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libraries

# Design
set_thread_count $threads
set_design_rules -same_polarity
read_rtl -top $top {*}[read_list $filelist]
link_design $top

# The constraints tell the units apart by the design name, as the router
# gives it.
set ::env(DESIGN_NAME) $top
read_sdc $sdc

# Synthesis
# The balanced goal spends the slack on area once its layout estimate meets
# the clock, which left the ideal-clock slack of the mixing rounds negative.
# The speed goal keeps the margin for about 2% more area.
synthesize -goal speed
write_netlist $output/$top.v

# Reports
report_results
stat -flat
