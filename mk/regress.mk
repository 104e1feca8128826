# =============================================================================
# regress.mk
# Seed sweep of the random tests, outside CI
# =============================================================================

# Every random, hammer, reset and reload test of the top-level list runs on
# REGRESS_SEEDS seeds in the reduced sets and REGRESS_SEEDS_FULL seeds in the
# full sets, two-socket and three-socket alike. CI keeps the fixed seeds of
# the list. REGRESS_ONLY, a regular expression on the test names, sweeps some
# lines alone on the seeds that the whole sweep gives them.
REGRESS_SEEDS      ?= 100
REGRESS_SEEDS_FULL ?= 20
REGRESS_SEED_BASE  ?= 1000
REGRESS_JOBS       ?= 2
REGRESS_TIMEOUT    ?= 3600
REGRESS_SETS       ?= reduced full reduced_s3 full_s3
REGRESS_ONLY       ?=

.PHONY: regress

regress:
	@$(MAKE) --no-print-directory tb-build TB_SETS="$(REGRESS_SETS)"
	@TB_JOBS=$(REGRESS_JOBS) TB_TIMEOUT=$(REGRESS_TIMEOUT) TB_SEEDS=$(REGRESS_SEEDS) \
	  TB_SEEDS_FULL=$(REGRESS_SEEDS_FULL) TB_SEED_BASE=$(REGRESS_SEED_BASE) TB_ONLY='$(REGRESS_ONLY)' \
	  dv/tb/rw_tb_run.sh $(TB_BUILD) $(REGRESS_SETS)
