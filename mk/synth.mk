# =============================================================================
# synth.mk
# Synthesis and slow-corner timing through OpenROAD flow
# =============================================================================

SYN_BUILD    := $(BUILD)/syn
SYN_CORES    ?= 2
SYN_BUDGET   := 150000
SYN_UNITS    := rw_cfl=44000 rw_fab_if=17000 rw_vca=14500 rw_lnk_if=14000 \
                rw_pe=13500 rw_dbuf=12000 rw_itrk=8000 rw_otrk=7000 \
                rw_sf=8000 rw_csr=2000
SYN_FILELIST ?= rtl/rw_ccb.f
STA          ?= sta
UNIT         ?=

.PHONY: synth synth-unit

# -----------------------------------------------------------------------------
# Flow call
# -----------------------------------------------------------------------------

# The reduced size set gets a work folder of its own, because the flow sees
# no change of RW_SIZE and would keep the other size's netlist
syn_dir  = $(SYN_BUILD)/$(1)$(if $(filter reduced,$(RW_SIZE)),_reduced)
syn_work = $(abspath $(call syn_dir,$(1)))

# The flow is started with a clean MAKEFLAGS so that this make's variables and
# job server do not leak into it. Yosys needs a short TMPDIR or abc hangs.
syn_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp \
  $(MAKE) --no-print-directory -C $$FLOW_HOME \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk PROJECT_ROOT=$(CURDIR) \
  RW_TOP=$(1) RW_FILELIST=$(SYN_FILELIST) WORK_HOME=$(call syn_work,$(1)) \
  NUM_CORES=$(SYN_CORES)

# Endpoint classes that must be timed, which the full block and rw_cfl have
syn_classes_rw_ccb := "macro pins" "compare flops" "other reg"
syn_classes_rw_cfl := "compare flops" "other reg"

# Report sections beyond the common ones
syn_sections_rw_ccb := "Port paths of each unit"

define syn_run
	@test -f "$$FLOW_HOME/Makefile" || \
	  { echo "synth: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	@command -v $(STA) > /dev/null || { echo "synth: $(STA) not found"; exit 1; }
	@mkdir -p $(call syn_dir,$(1))
	@rm -f $(call syn_dir,$(1))/summary.txt
	$(call syn_flow,$(1)) \
	  $(call syn_work,$(1))/results/asap7/$(1)/base/1_2_yosys.v \
	  > $(call syn_dir,$(1))/flow.log 2>&1 || \
	  { tail -n 30 $(call syn_dir,$(1))/flow.log; echo "synth $(1): flow failed"; exit 1; }
	@$(call syn_flow,$(1)) print-LIB_FILES | sed -n 's/^LIB_FILES: //p' \
	  > $(call syn_dir,$(1))/libs.txt
	@test -s $(call syn_dir,$(1))/libs.txt || { echo "synth $(1): no libraries"; exit 1; }
	PROJECT_ROOT=$(CURDIR) RW_TOP=$(1) RW_OUT=$(call syn_dir,$(1)) RW_BUDGET=$(SYN_BUDGET) RW_UNPLACED=1 \
	  RW_UNIT_BUDGETS="$(SYN_UNITS)" \
	  RW_LIBS=$(call syn_dir,$(1))/libs.txt RW_SDC=syn/rw_ccb.sdc \
	  RW_NETLIST=$(call syn_work,$(1))/results/asap7/$(1)/base/1_2_yosys.v \
	  $(STA) -no_splash -exit syn/rw_sta.tcl > $(call syn_dir,$(1))/sta.log 2>&1; \
	  status=$$?; \
	  if [ ! -s $(call syn_dir,$(1))/summary.txt ]; then \
	    tail -n 30 $(call syn_dir,$(1))/sta.log; echo "synth $(1): no timing report"; exit 1; \
	  fi; \
	  cat $(call syn_dir,$(1))/summary.txt; \
	  for section in "Cells per unit" "Worst setup slack" "Setup slack by endpoint class" \
	                 "Worst 10 paths" $(syn_sections_$(1)); do \
	    grep -q "^$$section" $(call syn_dir,$(1))/summary.txt || \
	      { echo "synth $(1): report lacks $$section"; exit 1; }; \
	  done; \
	  sed -n '/^Cells per unit/,/^$$/p' $(call syn_dir,$(1))/summary.txt | sed '1d;$$d' | \
	    grep -Ev '^  [a-z_()]+ +[0-9]+( +[0-9]+  (within|OVER))?$$' && \
	    { echo "synth $(1): unparsed line in the cell counts"; exit 1; }; \
	  sed -n '/^Setup slack by endpoint class/,/^$$/p' $(call syn_dir,$(1))/summary.txt | \
	    sed '1d;$$d' > $(call syn_dir,$(1))/classes.txt; \
	  grep -Ev '^  (macro pins|compare flops|other reg|other port) +(-?[0-9]+\.[0-9]  (met  |SHORT|-    )  .+|none)$$' \
	    $(call syn_dir,$(1))/classes.txt && \
	    { echo "synth $(1): unparsed line in the endpoint classes"; exit 1; }; \
	  for class in $(syn_classes_$(1)); do \
	    grep -Eq "^  $$class +-?[0-9]" $(call syn_dir,$(1))/classes.txt || \
	      { echo "synth $(1): no slack for $$class"; exit 1; }; \
	  done; \
	  if [ $$status -ne 0 ]; then echo "synth $(1): FAIL"; exit 1; fi; \
	  echo "synth $(1): pass"
endef

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------

synth:
	$(call syn_run,rw_ccb)

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=<module>"; exit 1; }
	$(call syn_run,$(UNIT))
