# =============================================================================
# pnr.mk
# Layout at the reduced size through OpenROAD flow
# =============================================================================

PNR_BUILD := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_STEP  ?= finish

.PHONY: pnr pnr-unit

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

pnr:
	$(call pnr_run,rw_ccb)

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: give UNIT=<module>"; exit 1; }
	$(call pnr_run,$(UNIT))
