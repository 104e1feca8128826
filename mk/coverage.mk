# =============================================================================
# coverage.mk
# Line, branch and cover point coverage of the top-level tests
# =============================================================================

COV_BUILD := $(BUILD)/cov
COV_SETS  := reduced reduced_s3
COV_MIN   ?= 90
COV_EXCL  := mk/coverage_exclusions.tsv
COV_SRCS  := $(TB_SRCS) dv/tb/rw_tb_cover.sv

.PHONY: coverage cov-build

cov-build: $(foreach set,$(COV_SETS),$(COV_BUILD)/$(set)/Vrw_tb_top)

$(COV_BUILD)/%/Vrw_tb_top: $(TB_DEPS) dv/tb/rw_tb_cover.sv
	@mkdir -p $(COV_BUILD)/$*
	$(VERILATOR) $(TB_FLAGS) --coverage-line --coverage-user --Mdir $(COV_BUILD)/$* \
	  -o Vrw_tb_top $(TB_DEFS_$*) -f rtl/rw_ccb_trace.f -f rtl/ram_models.f $(COV_SRCS) \
	  > $(COV_BUILD)/$*/build.log 2>&1 || { tail -n 40 $(COV_BUILD)/$*/build.log; exit 1; }

# The tests run as in make test, each writing its own data file. A failing
# test still counts its coverage, and fails the target after the figures.
# The run is the full test list of both reduced sets with every check on,
# so CI takes it in place of those sets in make test.
coverage: cov-build
	@rm -f $(foreach set,$(COV_SETS),$(COV_BUILD)/$(set)/*.dat)
	@TB_JOBS=$(TB_JOBS) TB_COVERAGE=1 dv/tb/rw_tb_run.sh $(COV_BUILD) $(COV_SETS) \
	  > $(COV_BUILD)/tests.log; tests=$$?; \
	grep '^FAIL' $(COV_BUILD)/tests.log; tail -n 1 $(COV_BUILD)/tests.log; \
	verilator_coverage --write $(COV_BUILD)/coverage.dat \
	  $(foreach set,$(COV_SETS),$(COV_BUILD)/$(set)/*.dat) && \
	verilator_coverage --write-info $(COV_BUILD)/coverage.info $(COV_BUILD)/coverage.dat && \
	scripts/rw_covsum.py $(COV_BUILD)/coverage.info $(COV_BUILD)/coverage.dat --exclusions $(COV_EXCL) \
	  --plan dv/tb/rw_tb_cover.sv --min $(COV_MIN) && \
	[ $$tests -eq 0 ]
