# =============================================================================
# config.mk : OpenROAD flow settings for ow_top and its units
# =============================================================================

PROJECT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design
# UNIT names the module laid out, ow_top or one of its units. A unit is
# synthesized as the top, with each interface port flattened to one port a
# modport member.
UNIT                      ?= ow_top
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export PLATFORM            = asap7
export VERILOG_FILES      := $(shell cd $(PROJECT) && flatten() { while read -r word path; do \
  case "$$word" in (-f) flatten < "$$path" ;; (""|//*) ;; (*) echo "$(PROJECT)/$$word" ;; esac; \
  done; }; flatten < rtl/ow_top.f)
export SDC_FILE            = $(PROJECT)/syn/ow_top.sdc
export SYNTH_NETLIST_FILES ?= $(PROJECT)/build/pnr/$(UNIT)/synth/$(UNIT).v

# Macros
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS     = $(LIB_DIR)/fakeregfile_128x64.lib \
                             $(LIB_DIR)/fakeram7_256x256.lib \
                             $(LIB_DIR)/fakeram7_64x256.lib
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# Corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Reports
# The final report gives slack over both corners at once. This hook adds the
# slack of each corner and the routing status for the sign-off check.
export POST_FINAL_REPORT_TCL = $(PROJECT)/syn/report_corners.tcl

# Floorplan and placement
export CORE_UTILIZATION    = 45
export PLACE_DENSITY       = 0.60

# Timing repair
# Hold is repaired to 10 ps beyond the constraint, because the routed wires
# differ a little from the estimate of the repair. ow_issue and ow_addr take
# 20 ps, because with 10 ps a few of their paths ended up to 3.7 ps short of
# hold at the fast corner once routed.
export HOLD_SLACK_MARGIN   = 10

# Die size
# ow_share and ow_addr have about 6,700 and 2,300 ports. The die at 45%
# utilization has too short an edge for them, so their cores are filled less.
ifeq ($(UNIT),ow_share)
export CORE_UTILIZATION    = 30
endif

# Hold cells of ow_share
# Most hold cells of ow_share sit on paths between its own registers, and
# hold repair after the clock tree stops at its cap on added cells. Built
# from BUFx2, the routed unit held 31,443 hold cells (19% of its cell area),
# and with the platform's hold buffers (HB*xp67) 18,364 (12%). HB4xp67 gives
# about 2.3 times the delay of BUFx2 for 1.4 times its area, so the hold
# buffers are taken out of the cells that the platform bars for congestion,
# and the other xp cells stay barred. The platform's settings are read after
# this file, so the list is an override.
ifeq ($(UNIT),ow_share)
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* \
                                 M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*
endif

# Hold repair of ow_addr and ow_issue
# A second hold repair with a higher cap follows the clock tree. The flow's
# own repair stops at its cap with hold still failing: in ow_addr (about
# 1,600 buffers) at WC on returns from the input ports straight into
# registers and at BC inside the step buffer, in ow_issue (about 20,700) on
# inputs into registers that sit up to 260 ps down its clock tree.
ifeq ($(UNIT),ow_addr)
export CORE_UTILIZATION    = 20
export HOLD_SLACK_MARGIN   = 20
export POST_CTS_TCL        = $(PROJECT)/syn/hold_repair.tcl
endif
ifeq ($(UNIT),ow_issue)
export POST_CTS_TCL        = $(PROJECT)/syn/hold_repair.tcl
endif

# Macro floorplan of ow_issue
# The read tracker macro is placed by hand at the left edge of the core with
# its pins facing open rows, and the ports keep off that edge. Placed by the
# macro placer, it left router DRC violations on M4 along its pin edge
# (shorts to the grid among them) at 35% and 45% fill, with or without rows
# kept 5 um from its sides.
ifeq ($(UNIT),ow_issue)
export CORE_UTILIZATION    = 35
export HOLD_SLACK_MARGIN   = 20
export MACRO_PLACEMENT_TCL = $(PROJECT)/syn/ow_issue_macros.tcl
export MACRO_ROWS_HALO_X   = 5
export PLACE_PINS_ARGS     = -exclude left:*
endif

# Macro floorplan of ow_fmap
# The macros of ow_fmap are placed by hand in columns with their pins facing
# open rows, and the rows keep 5 um from every macro edge as a channel for
# the pin wires. The side columns fill the left and right edges of the core,
# so the ports go to the top and bottom edges only.
ifeq ($(UNIT),ow_fmap)
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 190.08 230.04
export CORE_AREA           = 2.16 2.16 187.92 227.88
export MACRO_PLACEMENT_TCL = $(PROJECT)/syn/ow_fmap_macros.tcl
export MACRO_ROWS_HALO_X   = 5
export PLACE_PINS_ARGS     = -exclude left:* -exclude right:*
endif
