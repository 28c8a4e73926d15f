# =============================================================================
# Makefile  Lint, test, synthesis and sign-off targets
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eo pipefail -c

TOP         := ow_top
RTL_LIST    := rtl/ow_top.f
MACRO_LIST  := dv/models/macros.f
CHECK_LIST  := rtl/checkers/checkers.f
SDC         := syn/ow_top.sdc
TRN_TOP     := ow_trn_top
TRN_LIST    := rtl/ow_trn_top.f
TRN_CHECKS  := rtl/checkers/trn_checkers.f
BUILD       := build
JOBS        := $(shell python3 dv/run.py --cpus)

MACRO_MODELS := $(shell cat $(MACRO_LIST))
MURPHI       := $(wildcard model/*.m)
WAIVERS      := $(wildcard lint/waivers.vlt)
COVER_GOAL   := 90

UNITS        := ow_issue ow_fmap ow_share ow_cmp ow_regs ow_addr ow_seq
PNR          := $(BUILD)/pnr
PNR_UNITS     = $(or $(UNIT),$(UNITS))
PNR_CORES    := $(shell cores=$$(( $(JOBS) / 2 )); echo $$(( cores > 0 ? cores : 1 )))
PNR_SOURCE   ?= .
GATES         = $(PNR)/gates

include tools/tools.mk

.PHONY: ci lint lint-verilator lint-slang test test-trn elab coverage formal formal-online model synth \
        mutants clean pnr pnr-source gates trn-full synth-trn

# In ci every listed test runs once, the training block's on the simulator
# and the BIST's on Verilator under coverage, because running the BIST's
# tests on both would double the longest part of ci. make test runs both
# blocks on the simulator.
ci: lint elab test-trn coverage formal mutants

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang

# Each block is linted as its own top, and a failure of either fails the
# target once both have run.
lint-verilator:
	status=0; \
	verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS) \
	  -f $(RTL_LIST) -f $(MACRO_LIST) -f $(CHECK_LIST) || status=1; \
	verilator --lint-only -Wall --top-module $(TRN_TOP) $(WAIVERS) \
	  -f $(TRN_LIST) -f $(MACRO_LIST) -f $(TRN_CHECKS) || status=1; \
	exit $$status

lint-slang:
	status=0; \
	slang --top $(TOP) --error-limit 50 -Werror \
	  -f $(RTL_LIST) -f $(MACRO_LIST) -f $(CHECK_LIST) || status=1; \
	slang --top $(TRN_TOP) --error-limit 50 -Werror \
	  -f $(TRN_LIST) -f $(MACRO_LIST) -f $(TRN_CHECKS) || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

test:
	python3 dv/run.py --jobs $(JOBS) --output $(BUILD)/tests

test-trn:
	python3 dv/run.py --jobs $(JOBS) --include 'trn-*' --output $(BUILD)/tests-trn

# Full-length runs of the training block's targets, outside ci. The lists in
# dv/lists/full hold the runs that ci takes in shortened form.
trn-full:
	python3 dv/run.py --jobs $(JOBS) --lists dv/lists/full --timeout 7200 --output $(BUILD)/trn-full

# The BIST's tests on Verilator. Stale results of tests that left the lists
# would count, so start clean. The report is written even when a test fails,
# and the target then fails.
coverage:
	rm -rf $(BUILD)/coverage
	mkdir -p $(BUILD)/coverage
	status=0; \
	python3 dv/run.py --jobs $(JOBS) --sim verilator --coverage --timeout 300 --exclude 'trn-*' --output $(BUILD)/coverage/tests || status=$$?; \
	verilator_coverage --write $(BUILD)/coverage/merged.dat $(BUILD)/coverage/tests/*/coverage.dat; \
	verilator_coverage --annotate $(BUILD)/coverage/annotated $(BUILD)/coverage/merged.dat \
	  | tee $(BUILD)/coverage/summary.txt; \
	verilator_coverage --write-info $(BUILD)/coverage/coverage.info $(BUILD)/coverage/merged.dat; \
	awk -v goal=$(COVER_GOAL) ' \
	  $$1 ~ /^(line|branch)$$/ { found[$$1] = 1; sub("%", "", $$3); \
	    if ($$3 + 0 < goal) { print $$1 " coverage " $$3 "% is below " goal "%"; short = 1 } } \
	  END { if (!found["line"] || !found["branch"]) { print "no coverage summary"; exit 1 } exit short }' \
	  $(BUILD)/coverage/summary.txt; \
	exit $$status

# Each block has its own table, and both run even when the first fails.
mutants:
	status=0; \
	python3 dv/mutants/run.py --jobs $(JOBS) || status=1; \
	python3 dv/mutants/run.py --jobs $(JOBS) --table dv/mutants/trn_mutants.tsv || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------

# Every task runs as its own sby call in a work folder of its own, as many at
# a time as there are CPUs to use, so that none waits for a CPU within its time
# limit. A call with --prefix would share one status database with the other
# tasks of its file and may remove it under them, so each call names its
# folder with -d. A call fails on
# anything but PASS, and the target fails if any one does. A run still going
# after its time limit is stopped and fails. The 16- and 32-ID tracker tasks
# are left out, because tracker_watch proves the free list at its full
# sizes, and so are the bounded route_merge tasks, which its unbounded tasks
# cover. The wait bound with windows and BIST grants takes longer than the
# rest together, so it has a target of its own outside ci (formal/README.rst).
FORMAL_RUNS           := tracker:ids4,ids8 tracker_watch:read,write \
                         wait_arb:read,write,read_mixed,write_mixed,read_flip,write_flip wait: route: \
                         route_merge:read_state,read_inside,read_order,write_state,write_inside,write_order \
                         firewall: bucket:prove,pdr
FORMAL_TIMEOUT        := 900
FORMAL_ONLINE_RUNS    := wait_online:bmc3,cover
FORMAL_ONLINE_TIMEOUT := 3600

# $(call formal_runs,runs,timeout,folder)
define formal_runs
rm -rf $(BUILD)/$(3)
mkdir -p $(BUILD)/$(3)
for run in $(1); do \
  name=$${run%%:*}; tasks=$${run#*:}; \
  if [ -z "$$tasks" ]; then echo "$$name"; else for task in $${tasks//,/ }; do echo "$$name $$task"; done; fi; \
done > $(BUILD)/$(3)/jobs
xargs -P $(JOBS) -L 1 sh -c 'job=$$0$${1:+_$$1}; code=0; \
  (cd formal && timeout $(2) sby -f -d ../$(BUILD)/$(3)/$$job $$0.sby $$1) \
    > $(BUILD)/$(3)/$$job.log 2>&1 || code=$$?; \
  echo $$code > $(BUILD)/$(3)/$$job.rc' < $(BUILD)/$(3)/jobs
status=0; \
while read name task; do \
  job=$$name$${task:+_$$task}; code=$$(cat $(BUILD)/$(3)/$$job.rc 2>/dev/null || echo missing); \
  echo "formal $$job: exit $$code"; \
  if [ "$$code" != 0 ]; then status=1; fi; \
done < $(BUILD)/$(3)/jobs; \
exit $$status
endef

formal:
	$(call formal_runs,$(FORMAL_RUNS),$(FORMAL_TIMEOUT),formal)

formal-online:
	$(call formal_runs,$(FORMAL_ONLINE_RUNS),$(FORMAL_ONLINE_TIMEOUT),formal-online)

# -----------------------------------------------------------------------------
# Protocol models
# -----------------------------------------------------------------------------

# Each model must finish within five minutes, or it is cut down.
model:
	@test -n "$(MURPHI)" || { echo "no Murphi model in model/"; exit 1; }
	mkdir -p $(BUILD)/model
	for source in $(MURPHI); do \
	  name=$$(basename $$source .m); \
	  rumur --output $(BUILD)/model/$$name.c $$source; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  status=0; timeout 300 $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1 || status=$$?; \
	  cat $(BUILD)/model/$$name.log; test $$status -eq 0 || exit 1; \
	done

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

elab:
	status=0; \
	( $(ELAB_COMMAND) ) || status=1; \
	( $(TRN_ELAB_COMMAND) ) || status=1; \
	exit $$status

synth:
	mkdir -p $(BUILD)/synth
	$(SYNTH_COMMAND)

# The training block on its own, into $(BUILD)/trn/synth
synth-trn:
	$(MAKE) --no-print-directory synth TOP=$(TRN_TOP) RTL_LIST=$(TRN_LIST) BUILD=$(BUILD)/trn

# -----------------------------------------------------------------------------
# Layout sign-off
# -----------------------------------------------------------------------------

# Each unit is synthesized, placed and routed, timed at both corners and proved
# equal to its RTL, two units at a time on half the cores each. UNIT picks one
# unit. The full run also simulates the synthesized top on its gates.
# PNR_SOURCE=build/pnr/source lays out the copy of the RTL that pnr-source took
# and checked, for use while the tree is being edited.
pnr:
	mkdir -p $(PNR)
	status=0; \
	$(MAKE) -k -j2 $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	if [ -z "$(UNIT)" ]; then $(MAKE) gates || status=1; fi; \
	cat $(foreach unit,$(PNR_UNITS),$(PNR)/$(unit)/summary.txt) > $(PNR)/summary.txt || status=1; \
	echo; cat $(PNR)/summary.txt; \
	exit $$status

# The flow and the proof record their exit codes, and the check fails on any
# that is not 0 or missing.
pnr-%:
	@test -n "$(filter $*,$(UNITS) $(TOP))" || { echo "$* is not a unit of $(TOP)"; exit 1; }
	rm -rf $(PNR)/$*
	mkdir -p $(PNR)/$*/synth
	date +%s > $(PNR)/$*/started
	$(PNR_SYNTH_COMMAND)
	status=0; ( $(PNR_FLOW_COMMAND) ) || status=$$?; echo $$status > $(PNR)/$*/flow.status
	( $(PNR_EQUIV_COMMAND) ) || true
	date +%s > $(PNR)/$*/finished
	python3 syn/check_pnr.py $(PNR)/$* $*

pnr-source:
	$(PNR_SOURCE_COMMAND)

# Synthesis of ow_top, then the reset check and a short March C- run with
# faults on its netlist. PNR_CORES sets the threads of both.
gates:
	rm -rf $(GATES)
	mkdir -p $(GATES)
	began=$$(date +%s); $(GATES_SYNTH_COMMAND); echo "synthesis $$(( $$(date +%s) - began )) s"
	$(GATES_COMMAND)

clean:
	rm -rf $(BUILD)
