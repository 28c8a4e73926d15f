# =============================================================================
# hold_repair.tcl : hold repair past the flow's buffer cap
# =============================================================================

# The flow's hold repair after the clock tree stops at a cap on added
# buffers, a share of the cells. A unit with few cells and many inter-unit
# inputs reaches that cap with hold still failing, so this pass repairs the
# rest with a cap of half the cells.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
