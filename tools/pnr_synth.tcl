# =============================================================================
# pnr_synth.tcl  Synthesis of one unit for layout with gatesyn
# =============================================================================

# Arguments: top, file list, SDC, output folder, threads, then Liberty files
# with the macros last. The unit is read as the top, so its interface ports
# become one flat port a modport member, named port.member.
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

# Reference for the equivalence check
file mkdir $output/eq
write_reference -findings $output/eq/ref.findings $output/eq/ref.v

# Synthesis
# The stages guide the equivalence check of the routed netlist.
synthesize -goal speed -stages $output/eq/stages
write_netlist $output/$top.v

# Reports
report_results
stat -flat
