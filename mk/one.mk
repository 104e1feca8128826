# =============================================================================
# one.mk
# One top-level test on the reduced set
# =============================================================================

# A crash, an assertion or the cycle watchdog is a failure; a wall-clock
# time-out prints no summary, so it is never counted as a result. The
# simulator seed follows the test's own, as in the full suite.
.PHONY: test-top-one

# A test listed for the three-socket sets runs on the reduced three-socket build
ONE_SET = $(if $(filter %_s3,$(shell awk -v t="$(T)" '$$1 == t { print $$2 }' dv/tb/rw_tb_tests.txt)),reduced_s3,reduced)

test-top-one: $(BUILD)/tb/$(ONE_SET)/Vrw_tb_top
	@args=$$(awk -v t="$(T)" '$$1 == t { $$1 = ""; $$2 = ""; print }' dv/tb/rw_tb_tests.txt); \
	[ -n "$$args" ] || { echo "test-top-one: no test $(T)"; exit 2; }; \
	log=$(BUILD)/tb/$(ONE_SET)/one_$(T).log; \
	seed=$$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<< "$$args"); \
	timeout 600 $(BUILD)/tb/$(ONE_SET)/Vrw_tb_top $$args +verilator+seed+$${seed:-1} > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 124 ]; then echo "test-top-one: $(T) timed out"; exit 3; fi; \
	if [ $$rc -eq 0 ] && grep -q '^TEST PASS' $$log; then \
	  echo "PASS $(T)"; echo "1 passed, 0 failed"; \
	else \
	  echo "FAIL $(T) $$(grep -m1 -E 'ERROR|%Error|Assertion|TEST FAIL' $$log | cut -c1-120)"; \
	  echo "0 passed, 1 failed"; exit 1; \
	fi

# Directed flows on the reduced set, the test of most mutants
TOP_DIRECTED := flow_rds flow_rdu flow_clu flow_wb flow_evict snp_filter_hit snp_filter_miss \
                snp_forward snp_from_peer wb_cross_snoop wb_cross_late dr1_two_sharers \
                dr2_dat_credits trk_full_snoops table_rd owned_local sf_evict_upgrade \
                bad_row_req bad_row_snp sr2_wb_owned_sharer sr3_comp_snoop_race \
                sr4_rsp_behind_req

.PHONY: test-top-directed

test-top-directed: $(BUILD)/tb/reduced/Vrw_tb_top
	@pass=0; fail=0; \
	for t in $(TOP_DIRECTED); do \
	  if $(MAKE) --no-print-directory -s test-top-one T=$$t > $(BUILD)/tb/reduced/one_$$t.out 2>&1; \
	  then pass=$$((pass + 1)); echo "PASS $$t"; \
	  elif grep -q '^0 passed, 1 failed' $(BUILD)/tb/reduced/one_$$t.out; \
	  then fail=$$((fail + 1)); grep -m1 '^FAIL' $(BUILD)/tb/reduced/one_$$t.out; \
	  else echo "test-top-directed: $$t did not run"; exit 3; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# One unit bench alone
.PHONY: test-unit-pe test-unit-cfl test-unit-csr

test-unit-pe test-unit-cfl test-unit-csr: test-unit-%:
	@$(MAKE) --no-print-directory test-unit UNIT_RUNS="$(filter $*.%,$(UNIT_RUNS))" UNIT_RAM=
