# =============================================================================
# formal.mk
# SymbiYosys proofs and their calibration
# =============================================================================

FORMAL_PROOFS ?= fifo port_credit trk_bank dbuf_alloc vca sf pe_row sf_cons vca_live trk_cons dbuf_cons
FORMAL_JOBS   ?= 2
FORMAL_BUILD  := $(BUILD)/formal
FORMAL_KNOWN  := formal/known_failures.txt
FORMAL_BUDGET ?= 3600
FORMAL_CAL    ?=

# The property modules and their binds also go into every testbench build,
# so each proof property runs in simulation as well. The proof harness parts
# are under FORMAL and drop out there.
FORMAL_SIM    := $(sort $(wildcard formal/rw_*_prop.sv)) $(sort $(wildcard formal/rw_*_bind.sv))
TB_SRCS       += $(FORMAL_SIM)

$(foreach set,reduced full reduced_s3 full_s3,$(TB_BUILD)/$(set)/Vrw_tb_top): $(FORMAL_SIM)

.PHONY: formal formal-cal

# Every task must end in PASS. An undecided proof, a tool error, a time-out
# or a missing result is a failure. A task listed in the known failures is
# reported as known only when it ended in FAIL or UNKNOWN, so a time-out or
# an error fails the target even for a listed task.
#
# Each task has its own time limit (timeout in its .sby file, for the task
# by name or for the whole file), and a task without one is not run and
# fails. sby has been seen to report a time-out and then not exit, so an sby
# run is stopped 60 s past its task's limit. FORMAL_BUDGET bounds the whole
# run in seconds, so CI keeps to its time. A task still running when it is
# spent is stopped, and one not yet started is not run, and both fail.
#
# Tasks of all proofs share one queue of FORMAL_JOBS solvers, so a proof with
# a single task does not leave the other solvers idle.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@for proof in $(FORMAL_PROOFS); do \
	  for task in $$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' formal/$$proof.sby); do \
	    limit=$$(sed -n "s/^$$task: *timeout \([0-9][0-9]*\) *$$/\1/p" formal/$$proof.sby | head -n 1); \
	    [ -n "$$limit" ] || limit=$$(sed -n "s/^timeout \([0-9][0-9]*\) *$$/\1/p" formal/$$proof.sby | head -n 1); \
	    echo "$$proof $$task $${limit:-0}"; \
	  done; \
	done > $(FORMAL_BUILD)/tasks.txt
	@date +%s > $(FORMAL_BUILD)/start.txt
	@xargs -P $(FORMAL_JOBS) -L 1 sh -c \
	  'log=$(FORMAL_BUILD)/$$0.$$1.log; \
	   if [ "$$2" -eq 0 ]; then echo "not started, no time limit in formal/$$0.sby" > $$log; exit 0; fi; \
	   left=$$(( $(FORMAL_BUDGET) - $$(date +%s) + $$(cat $(FORMAL_BUILD)/start.txt) )); \
	   if [ $$left -le 0 ]; then echo "not started, formal budget spent" > $$log; exit 0; fi; \
	   hard=$$(( $$2 + 60 )); stop="stopped 60s past its time limit of $$2s"; \
	   if [ $$left -lt $$hard ]; then hard=$$left; stop="stopped at the formal budget"; fi; \
	   TMPDIR=/tmp timeout -k 30 $$hard sby -f -j 1 -d $(FORMAL_BUILD)/$$0_$$1 formal/$$0.sby $$1 > $$log 2>&1; \
	   rc=$$?; [ $$rc -ne 124 ] && [ $$rc -ne 137 ] || echo "$$stop" >> $$log' \
	  < $(FORMAL_BUILD)/tasks.txt; true
	@pass=0; fail=0; bad=0; \
	known() { [ -f $(FORMAL_KNOWN) ] && awk -v t="$$1" '$$1 == t { found = 1 } END { exit !found }' $(FORMAL_KNOWN); }; \
	while read -r proof task limit; do \
	  log=$(FORMAL_BUILD)/$$proof.$$task.log; \
	  status=$$(sed -n "s/.*_$$task\] DONE (\([A-Z]*\).*/\1/p" $$log); \
	  secs=$$(sed -n "s/.*_$$task\] summary: Elapsed clock time .*(\([0-9]*\))/\1/p" $$log); \
	  hit=$$(sed -n "s/.*Reached TIMEOUT (\([0-9]*\) seconds).*/\1/p" $$log | head -n 1); \
	  case "$$status" in \
	    PASS)    reason="";; \
	    FAIL)    reason="counterexample";; \
	    UNKNOWN) reason="undecided";; \
	    TIMEOUT) reason="time limit of $${hit:-$$limit}s reached";; \
	    ERROR)   reason="tool error";; \
	    *)       status=NONE; reason="$$(grep -m 1 -E "^(not started|stopped)" $$log || echo "no result, see $$log")";; \
	  esac; \
	  if grep -q "formal budget" $$log; then reason="$$reason (FORMAL_BUDGET $(FORMAL_BUDGET)s)"; fi; \
	  if [ "$$status" = PASS ]; then pass=$$((pass + 1)); echo "PASS $$proof/$$task ($${secs}s)"; \
	  else fail=$$((fail + 1)); \
	    if { [ "$$status" = FAIL ] || [ "$$status" = UNKNOWN ]; } && known "$$proof/$$task"; then \
	      echo "FAIL $$proof/$$task $$status, $$reason ($${secs:-?}s, known)"; \
	    else echo "FAIL $$proof/$$task $$status, $$reason ($${secs:-?}s)"; bad=$$((bad + 1)); fi; \
	    grep "_$$task\].*failed assertion" $$log | sed 's/.*summary: *//' | head -n 3; \
	  fi; \
	done < $(FORMAL_BUILD)/tasks.txt; \
	echo "formal: $$pass passed, $$fail failed"; \
	[ $$bad -eq 0 ]

# Each known bug of formal/rw_fv_bugs.tsv must make its proof fail.
# FORMAL_CAL limits the run to the bug IDs or proofs that it names.
formal-cal:
	@mkdir -p $(FORMAL_BUILD)
	TMPDIR=/tmp formal/rw_fv_cal.py $(FORMAL_BUILD)/cal $(FORMAL_CAL)
