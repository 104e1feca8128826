# =============================================================================
# mutants.mk
# One-line RTL faults run against their tests
# =============================================================================

MUT_JOBS    ?= 4
MUT_TB_JOBS ?= 1
MUT_TIMEOUT ?= 1800
MUT_ONLY    ?=

# The wall-clock limit of one row covers the rebuild of its test in the
# mutant copy. An engine bench rebuild took more than 900 s on a machine
# loaded with layouts.

.PHONY: mutants

# MUT_ONLY narrows the run to some row ids or units (MUT_ONLY="pe M07").
# The unmutated baseline runs in this tree and build folder, so a test
# binary that make test has built is reused.
mutants:
	MUT_BUILD=$(BUILD)/mut MUT_BASE_BUILD=$(BUILD) MUT_JOBS=$(MUT_JOBS) \
	  MUT_TB_JOBS=$(MUT_TB_JOBS) MUT_TIMEOUT=$(MUT_TIMEOUT) \
	  scripts/rw_mutrun.sh $(MUT_ONLY)
