# =============================================================================
# ow_top.sdc : clock and port constraints for ow_top and its units
# =============================================================================

# ASAP7 time unit is the picosecond
set clock_period 3125.0

# Clock
create_clock -name clk -period $clock_period [get_ports clk]

# Port clock
# Every port is timed from a virtual clock that stands for the clock at the
# registers on the far side of the port. Its latency is a budget for the
# neighbouring logic, counted from the clk pin. Between units it cancels,
# because the inter-unit budgets below add up for any trees. The latency is
# not taken from the built trees, because the tree builder then spends skew
# on the port paths and the trees do not settle.
set port_latency 100.0

create_clock -name port_clk -period $clock_period
set_clock_latency -source $port_latency [get_clocks port_clk]
set_clock_uncertainty 50 [get_clocks {clk port_clk}]

# =============================================================================
# Ports of the design
# =============================================================================

# The router names the design in DESIGN_NAME, and the synthesis scripts set
# it to their top. A unit is laid out with its interface ports flattened to
# one port a modport member (port.member).
set design $::env(DESIGN_NAME)

set data_inputs  [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]

# Block ports of ow_top as each unit names them. In ow_seq, ow_addr,
# ow_issue and ow_cmp the rst_n port carries the BIST reset from ow_regs.
set block_patterns {
  apb_* tm_axi_* cpu_axi_* ddr_axi_* irq
  psel penable pwrite paddr pwdata pstrb pprot prdata pready pslverr
  tm.* cpu.* ddr.*
}
if {$design ni {ow_seq ow_addr ow_issue ow_cmp}} {
  lappend block_patterns rst_n
}

set units {ow_regs ow_seq ow_addr ow_issue ow_cmp ow_fmap ow_share}
if {$design in $units} {
  set block_ports [get_ports -quiet $block_patterns]
} else {
  set block_ports [concat $data_inputs $data_outputs]
}

# =============================================================================
# Block ports
# =============================================================================

# Logic outside the block takes up to 30% of the cycle at the slow corner and
# at least 5% at the fast corner, on inputs and outputs alike.
set block_inputs  [delete_from_list $data_inputs [delete_from_list $data_inputs $block_ports]]
set block_outputs [delete_from_list $data_outputs [delete_from_list $data_outputs $block_ports]]

if {[llength $block_inputs]} {
  set_input_delay  -max [expr {0.30 * $clock_period}] -clock port_clk $block_inputs
  set_input_delay  -min [expr {0.05 * $clock_period}] -clock port_clk $block_inputs
}
if {[llength $block_outputs]} {
  set_output_delay -max [expr {0.30 * $clock_period}] -clock port_clk $block_outputs
  set_output_delay -min [expr {0.05 * $clock_period}] -clock port_clk $block_outputs
}

# =============================================================================
# Inter-unit ports
# =============================================================================

# A net between two units is given an arrival time at the driver's output,
# as a share of the period. The driver's maximum output delay is the rest of
# the period and the receiver's maximum input delay is the arrival time, so
# the two ends together never use more than one cycle. The minimum delays
# are zero at both ends, so the driver's minimum output delay is minus the
# receiver's. Each end's own check takes the port clock's uncertainty once,
# which covers up to 50 ps of skew between the clk pins of the units.
set unit_inputs  [delete_from_list $data_inputs $block_inputs]
set unit_outputs [delete_from_list $data_outputs $block_outputs]

# Nets that end in a register arrive at half the period. The configuration
# arrives at 0.35, because ow_regs drives every field of it straight from a
# register, and the firewall of ow_share decodes with the map and compares
# with the windows in one cycle.
set default_arrival 0.50
set config_arrival  0.35

# Nets on paths through a unit
# These paths run from a register in one unit through the logic of a second
# unit, and on to a third unit or a block port, in one cycle. Each such net
# is listed at both ends with its arrival time, so the unit it passes
# through keeps the difference:
#   ow_regs   pslverr, pready and prdata from the status of ow_seq, ow_share
#             and ow_fmap, 0.55 to the 0.70 of the APB output
#   ow_fmap   classify_busy from classify, 0.40 to 0.55
#   ow_share  bist_outstanding from the BIST request valids, 0.35 to 0.55
#   ow_share  BIST request readies from the valids, the configuration's
#             mode, soft reset and run_active, 0.35 to 0.60
#   ow_seq    engine_idle from addr_idle and issue_idle, 0.35 to 0.50
#   ow_cmp    cmp_busy from the valid of the decoded return, 0.35 to 0.50
# The block reset reaches the BIST reset of ow_regs from its block input at
# 0.30, and rst_n of ow_share reaches its outputs, both within the default.
# The BIST request addresses arrive at 0.40, because ow_share decodes them
# with the map and compares them with the windows in the cycle they arrive.
set through_arrivals {
  ow_regs {
    share_ctl.soft_reset       0.35
    fmap_ctl.classify          0.40
    fmap_ctl.classify_busy     0.55
    fmap_ctl.rd_ack            0.55
    fmap_ctl.rd_data           0.55
    seq_ctl.busy               0.55
    seq_ctl.state              0.55
    share_ctl.bist_outstanding 0.55
    share_ctl.soft_reset_busy  0.55
    share_ctl.windows_closed   0.55
  }
  ow_seq {
    run.run_active             0.35
    run.addr_idle              0.35
    run.issue_idle             0.35
    ctl.busy                   0.55
    ctl.state                  0.55
  }
  ow_addr {
    run.addr_idle              0.35
    ret_out.valid              0.35
  }
  ow_issue {
    run.run_active             0.35
    run.issue_idle             0.35
    axi.ar_valid               0.35
    axi.aw_valid               0.35
    axi.w_valid                0.35
    axi.ar_addr                0.40
    axi.aw_addr                0.40
    axi.ar_ready               0.60
    axi.aw_ready               0.60
    axi.w_ready                0.60
  }
  ow_cmp {
    ret.valid                  0.35
  }
  ow_fmap {
    ctl.classify               0.40
    ctl.classify_busy          0.55
    ctl.rd_ack                 0.55
    ctl.rd_data                0.55
  }
  ow_share {
    ctl.soft_reset             0.35
    run.run_active             0.35
    bist.ar_valid              0.35
    bist.aw_valid              0.35
    bist.w_valid               0.35
    bist.ar_addr               0.40
    bist.aw_addr               0.40
    bist.ar_ready              0.60
    bist.aw_ready              0.60
    bist.w_ready               0.60
    ctl.bist_outstanding       0.55
    ctl.soft_reset_busy        0.55
    ctl.windows_closed         0.55
  }
}

if {[llength $unit_inputs]} {
  set_input_delay  -max [expr {$default_arrival * $clock_period}] -clock port_clk $unit_inputs
  set_input_delay  -min 0.0 -clock port_clk $unit_inputs
}
if {[llength $unit_outputs]} {
  set_output_delay -max [expr {(1.0 - $default_arrival) * $clock_period}] -clock port_clk $unit_outputs
  set_output_delay -min 0.0 -clock port_clk $unit_outputs
}

set config_ports [get_ports -quiet cfg.*]
if {$design in $units && [llength $config_ports]} {
  if {$design eq "ow_regs"} {
    set_output_delay -max [expr {(1.0 - $config_arrival) * $clock_period}] -clock port_clk $config_ports
  } else {
    set_input_delay  -max [expr {$config_arrival * $clock_period}] -clock port_clk $config_ports
  }
}

if {[dict exists $through_arrivals $design]} {
  dict for {name arrival} [dict get $through_arrivals $design] {
    set ports [get_ports $name]
    if {[get_property [lindex $ports 0] direction] eq "input"} {
      set_input_delay  -max [expr {$arrival * $clock_period}] -clock port_clk $ports
    } else {
      set_output_delay -max [expr {(1.0 - $arrival) * $clock_period}] -clock port_clk $ports
    }
  }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs
