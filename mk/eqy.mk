# =============================================================================
# eqy.mk
# Trace build equivalence against the shipped build
# =============================================================================

EQY       ?= eqy
EQY_JOBS  ?= 2
EQY_BUILD := $(BUILD)/eqy
EQY_WORK  := $(EQY_BUILD)/rw_eqy

.PHONY: eqy

# Every partition must report its own proof. A port left out of the match
# would otherwise drop out of the comparison without a failure.
eqy:
	@mkdir -p $(EQY_BUILD)
	TMPDIR=/tmp $(EQY) -f -j $(EQY_JOBS) -d $(EQY_WORK) syn/rw_eqy.eqy \
	  > $(EQY_BUILD)/eqy.log 2>&1 || \
	  { grep -v 'boxed module' $(EQY_BUILD)/eqy.log | tail -n 30; echo "eqy: FAIL"; exit 1; }
	@awk 'FILENAME ~ /matched\.ids$$/ { gold[$$2]; gate[$$3]; next } \
	  / P=[IO]/ && !(FILENAME ~ /gold\.ids$$/ ? $$2 in gold : $$2 in gate) \
	    { print "eqy: unmatched port " $$2 " in " FILENAME; bad = 1 } \
	  END { exit bad }' \
	  $(EQY_WORK)/matched.ids $(EQY_WORK)/gold.ids $(EQY_WORK)/gate_recoded.ids
	@grep -q 'Successfully proved designs equivalent' $(EQY_BUILD)/eqy.log || \
	  { echo "eqy: not proved"; exit 1; }
	@total=$$(wc -l < $(EQY_WORK)/summary_targets.list); \
	  proved=$$(grep -c 'Successfully proved equivalence of partition' $(EQY_BUILD)/eqy.log); \
	  echo "eqy: $$proved of $$total partitions proved"; \
	  [ "$$total" -gt 0 ] && [ "$$proved" -eq "$$total" ] || { echo "eqy: FAIL"; exit 1; }
	@grep 'Elapsed clock time' $(EQY_BUILD)/eqy.log | sed 's/.*summary: /eqy: /'
	@echo "eqy: pass"
