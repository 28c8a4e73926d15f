# =============================================================================
# tools.mk  Commands of the team's synthesis tool
# =============================================================================

FLOW_HOME  ?= /opt/orfs/flow
ASAP7_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow corner, standard cells ahead of the macros
SLOW_LIBS  := $(ASAP7_LIBS)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIBS)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
              $(ASAP7_LIBS)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIBS)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              $(ASAP7_LIBS)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS := $(ASAP7_LIBS)/fakeregfile_128x64.lib \
              $(ASAP7_LIBS)/fakeram7_256x256.lib \
              $(ASAP7_LIBS)/fakeram7_64x256.lib

# Design rule check
# The macro models are read as trusted cells. With --rules chip and
# --no-latches any latch, loop, undriven or doubly driven net fails the run.
ELAB_COMMAND = gatesyn lint --top $(TOP) --rules chip --no-latches \
  $(addprefix --ours ,$(MACRO_MODELS)) -f $(RTL_LIST)

# Synthesis and its summary
SYNTH_COMMAND = gatesyn tools/synth.tcl $(TOP) $(RTL_LIST) $(SDC) $(BUILD)/synth $(JOBS) \
  $(SLOW_LIBS) $(MACRO_LIBS) 2>&1 | tee $(BUILD)/synth/synth.log; \
  awk '/^(cells|registers|area|worst slack|total negative slack) / && !seen[$$0]++' \
    $(BUILD)/synth/synth.log | tee $(BUILD)/synth/summary.txt; \
  awk '$$1 == "cells" { cells = 1 } $$1 == "worst" { slack = $$3; timed = 1 } \
    END { if (!cells || !timed) { print "synthesis summary incomplete"; exit 1 } \
          if (slack < 0) { print "setup slack " slack " ps at the slow corner"; exit 1 } }' \
    $(BUILD)/synth/summary.txt
