# =============================================================================
# pnr.mk
# Layout at the reduced size through OpenROAD flow
# =============================================================================

PNR_BUILD := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_STEP  ?= finish
TCLSH     ?= tclsh

# Units in the order that make pnr lays them out, smallest first
PNR_UNITS ?= rw_csr rw_otrk rw_itrk rw_sf rw_vca rw_lnk_if rw_cfl rw_dbuf \
             rw_fab_if rw_pe

.PHONY: pnr pnr-unit pnr-summary pnr-budget pnr-retime

# -----------------------------------------------------------------------------
# Flow call
# -----------------------------------------------------------------------------

# Layout runs the reduced size set only. Every step leaves its result in the
# work folder, so a second call resumes after the last finished step. The
# finish step stops at the final report, as GDS merging adds nothing to the
# sign-off figures.
pnr_work = $(abspath $(PNR_BUILD)/$(1))
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp \
  $(MAKE) --no-print-directory -C $$FLOW_HOME \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk PROJECT_ROOT=$(CURDIR) \
  RW_TOP=$(1) RW_SIZE=reduced RW_FILELIST=rtl/rw_ccb.f \
  WORK_HOME=$(call pnr_work,$(1)) NUM_CORES=$(PNR_CORES)
pnr_target = $(if $(filter finish,$(PNR_STEP)), \
  $(call pnr_work,$(1))/logs/asap7/$(1)/base/6_report.log,$(PNR_STEP))

define pnr_run
	@test -f "$$FLOW_HOME/Makefile" || \
	  { echo "pnr: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	@mkdir -p $(PNR_BUILD)/$(1)
	@rm -f $(PNR_BUILD)/$(1)/summary.txt
	@echo "pnr $(1): flow to $(PNR_STEP), log in $(PNR_BUILD)/$(1)/flow.log"
	@/usr/bin/time -v -a -o $(PNR_BUILD)/$(1)/time.txt \
	  $(call pnr_flow,$(1)) $(call pnr_target,$(1)) \
	  >> $(PNR_BUILD)/$(1)/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_BUILD)/$(1)/flow.log; echo "pnr $(1): flow failed"; exit 1; }
	@if [ "$(PNR_STEP)" = finish ]; then \
	  $(call pnr_flow,$(1)) run RUN_SCRIPT=$(CURDIR)/syn/rw_pnr_report.tcl \
	    RUN_LOG_NAME_STEM=rw_pnr_report RW_SUMMARY=$(abspath $(PNR_BUILD)/$(1))/summary.txt \
	    > $(PNR_BUILD)/$(1)/report.log 2>&1; \
	  status=$$?; \
	  if [ ! -s $(PNR_BUILD)/$(1)/summary.txt ]; then \
	    tail -n 30 $(PNR_BUILD)/$(1)/report.log; echo "pnr $(1): no sign-off report"; exit 1; \
	  fi; \
	  cat $(PNR_BUILD)/$(1)/summary.txt; \
	  if [ $$status -ne 0 ]; then echo "pnr $(1): FAIL"; exit 1; fi; \
	  echo "pnr $(1): pass"; \
	fi
endef

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------

# A unit run times each port against its own share of the path to the next
# unit, so no layout runs unless the two shares of every such path fit in
# the cycle
pnr-budget:
	@command -v $(TCLSH) > /dev/null || { echo "pnr-budget: $(TCLSH) not found"; exit 1; }
	@$(TCLSH) syn/rw_budget_check.tcl $(CURDIR)

pnr-unit: pnr-budget
	@test -n "$(UNIT)" || { echo "pnr-unit: give UNIT=<module>"; exit 1; }
	$(call pnr_run,$(UNIT))

# -----------------------------------------------------------------------------
# Every unit
# -----------------------------------------------------------------------------

# The reduced block is past the size that one layout takes, so make pnr lays
# out every unit of PNR_UNITS and passes only when each passes. A unit's
# sign-off summary stands while no RTL or flow file has changed since it was
# written, so a second call resumes with the units left, and a unit that
# stopped midway resumes after its last finished step. A changed source lays
# the unit out afresh. A unit that fails does not stop the others. Units run
# side by side under make -j, each with PNR_CORES threads.
pnr_sources := $(shell sed -e '/^[+-]/d' -e '/^[[:space:]]*$$/d' $(CURDIR)/rtl/rw_ccb.f) \
               $(wildcard syn/*.tcl syn/*.sdc) syn/config.mk

pnr: pnr-budget
	@$(MAKE) --no-print-directory -k $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit)/summary.txt); \
	status=$$?; \
	$(MAKE) --no-print-directory pnr-summary && [ $$status -eq 0 ]

$(PNR_BUILD)/%/summary.txt: $(pnr_sources)
	@if [ -e $@ ]; then echo "pnr $*: sources changed, laid out afresh"; rm -rf $(PNR_BUILD)/$*; fi
	$(call pnr_run,$*)

# -----------------------------------------------------------------------------
# Timing a finished layout again
# -----------------------------------------------------------------------------

# The final database, parasitics and logs of a finished layout (PNR_FROM, by
# default the unit's own work folder) are copied into <unit>_retime and
# signed off again under the current constraints, without running the flow
PNR_FROM ?= $(PNR_BUILD)/$(UNIT)

pnr_files := results/6_final.odb results/6_final.spef logs/5_2_route.log \
             logs/6_report.log reports/5_route_drc.rpt

pnr-retime: pnr-budget
	@test -n "$(UNIT)" || { echo "pnr-retime: give UNIT=<module>"; exit 1; }
	@rm -rf $(PNR_BUILD)/$(UNIT)_retime
	@for file in $(pnr_files); do \
	  dir=$${file%%/*}/asap7/$(UNIT)/base; \
	  test -f $(PNR_FROM)/$$dir/$${file#*/} || \
	    { echo "pnr-retime: $(PNR_FROM) lacks $$dir/$${file#*/}"; exit 1; }; \
	  mkdir -p $(PNR_BUILD)/$(UNIT)_retime/$$dir; \
	  cp $(PNR_FROM)/$$dir/$${file#*/} $(PNR_BUILD)/$(UNIT)_retime/$$dir/; \
	done
	@$(call pnr_flow,$(UNIT)) WORK_HOME=$(abspath $(PNR_BUILD)/$(UNIT)_retime) \
	  run RUN_SCRIPT=$(CURDIR)/syn/rw_pnr_report.tcl RW_RETIME=1 \
	  RUN_LOG_NAME_STEM=rw_pnr_report \
	  RW_SUMMARY=$(abspath $(PNR_BUILD)/$(UNIT)_retime)/summary.txt \
	  > $(PNR_BUILD)/$(UNIT)_retime/report.log 2>&1; \
	status=$$?; \
	if [ ! -s $(PNR_BUILD)/$(UNIT)_retime/summary.txt ]; then \
	  tail -n 30 $(PNR_BUILD)/$(UNIT)_retime/report.log; echo "pnr-retime $(UNIT): no sign-off report"; exit 1; \
	fi; \
	cat $(PNR_BUILD)/$(UNIT)_retime/summary.txt; \
	if [ $$status -ne 0 ]; then echo "pnr-retime $(UNIT): FAIL"; exit 1; fi; \
	echo "pnr-retime $(UNIT): pass"

# Sign-off figures of every unit in one table, with the wall time and peak
# memory of its flow calls. A unit without a summary, a summary line that is
# missing or cannot be read, or a failed unit fails the target.
pnr_row = awk -v unit=$(1) ' \
  function num(value) { return value ~ /^[-+]?[0-9]+(\.[0-9]+)?$$/ } \
  FNR == 1 { file++ } \
  file == 1 && /^  signal nets /           { nets = $$3 } \
  file == 1 && /^  unrouted nets /         { unrouted = $$3 } \
  file == 1 && /^  router DRC violations / { drc = $$4 } \
  file == 1 && /^  logic cells /           { cells = $$3 } \
  file == 1 && /^  macros /                { macros = $$2 } \
  file == 1 && /^  WC /                    { wc_setup = $$2; wc_hold = $$3 } \
  file == 1 && /^  BC /                    { bc_setup = $$2; bc_hold = $$3 } \
  file == 1 && /^Result /                  { result = $$2 } \
  file == 2 && /Elapsed \(wall clock\)/ { \
    count = split($$NF, part, ":"); seconds = 0; \
    for (i = 1; i <= count; i++) seconds = seconds * 60 + part[i]; \
    wall += seconds; calls++ } \
  file == 2 && /Maximum resident set size/ { if ($$NF + 0 > peak) peak = $$NF + 0 } \
  END { \
    if (!(num(nets) && num(unrouted) && num(drc) && num(cells) && num(macros) && \
          num(wc_setup) && num(wc_hold) && num(bc_setup) && num(bc_hold) && \
          (result == "pass" || result == "fail") && calls > 0)) exit 2; \
    printf "%-10s %7d %5d %5d %7d %6d %9.1f %9.1f %9.1f %9.1f %6.2f %6.1f  %s\n", \
      unit, nets, unrouted, drc, cells, macros, wc_setup, wc_hold, bc_setup, bc_hold, \
      wall / 3600, peak / 1048576, result; \
    exit result != "pass" }' \
  $(PNR_BUILD)/$(1)/summary.txt $(PNR_BUILD)/$(1)/time.txt

pnr-summary: pnr-budget
	@bad=0; \
	echo "Layout per unit, ASAP7, reduced size (slack in ps, time in h, memory in GB)"; \
	printf "%-10s %7s %5s %5s %7s %6s %9s %9s %9s %9s %6s %6s  %s\n" unit nets unrtd drc \
	  cells macros "WC setup" "WC hold" "BC setup" "BC hold" time memory result; \
	for unit in $(PNR_UNITS); do \
	  if [ ! -s $(PNR_BUILD)/$$unit/summary.txt ] || [ ! -s $(PNR_BUILD)/$$unit/time.txt ]; then \
	    printf "%-10s not laid out\n" $$unit; bad=1; continue; \
	  fi; \
	  $(call pnr_row,$$unit); \
	  case $$? in \
	    0) ;; \
	    1) bad=1 ;; \
	    *) printf "%-10s summary or time record cannot be read\n" $$unit; bad=1 ;; \
	  esac; \
	done; \
	[ $$bad -eq 0 ] && echo "pnr-summary: every unit passes" || \
	  { echo "pnr-summary: FAIL"; exit 1; }
