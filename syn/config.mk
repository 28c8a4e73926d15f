# =============================================================================
# config.mk  OpenROAD flow settings for ow_top on ASAP7
# =============================================================================

PROJECT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design
export DESIGN_NAME         = ow_top
export DESIGN_NICKNAME     = ow_top
export PLATFORM            = asap7
export VERILOG_FILES      := $(shell cd $(PROJECT) && flatten() { while read -r word path; do \
  case "$$word" in (-f) flatten < "$$path" ;; (""|//*) ;; (*) echo "$(PROJECT)/$$word" ;; esac; \
  done; }; flatten < rtl/ow_top.f)
export SDC_FILE            = $(PROJECT)/syn/ow_top.sdc
export SYNTH_NETLIST_FILES ?= $(PROJECT)/build/synth/ow_top.v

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

# Floorplan and placement
export CORE_UTILIZATION    = 45
export PLACE_DENSITY       = 0.60
