# =============================================================================
# unit.mk
# Unit testbenches of the engine, conflict unit, registers and link
# =============================================================================

UNIT_DIR     := $(BUILD)/unit
UNIT_KNOWN   := dv/unit/known_failures.txt
UNIT_TIMEOUT ?= 300

# Units are found by name, so a bench builds only what it instantiates
UNIT_LIBS    := -y rtl/pkg -y rtl/pe -y rtl/cfl -y rtl/csr -y rtl/trk -y rtl/sf -y rtl/dbuf \
                -y rtl/ram -y rtl/ram/macros -y rtl/lnk -y rtl/fab

# Packages go first because a type cannot be found by name
UNIT_PKGS    := rtl/pkg/rw_cfg_pkg.sv rtl/pkg/rw_pkg.sv \
                $(filter-out rtl/pkg/rw_cfg_pkg.sv rtl/pkg/rw_pkg.sv,$(wildcard rtl/pkg/*.sv)) \
                $(filter-out rtl/pkg/%,$(wildcard rtl/*/rw_*_pkg.sv))

# The benches run a few thousand cycles, so an unoptimized C++ build is
# several times faster overall
UNIT_FLAGS   := --binary --timing --assert -Wall -Wno-fatal -j 2 +define+RW_REDUCED \
                -CFLAGS -O0 $(UNIT_LIBS)

# The engine bench reads the trace record, which only the verification
# build of the engine has
UNIT_DEFS_pe := +define+RW_TRACE

# -----------------------------------------------------------------------------
# Tests, as bench.test:seed
# -----------------------------------------------------------------------------

CFL_TESTS    := cam_hit:1 cam_same_cycle:1 lock_handoff:1 parked_first:1 park_run:1 frel_port:1 \
                woke_offer:1 resend:1 resend_moved:1 wake_parked:1 wake_pops:1 reset:1 rel_pick:1 \
                rel_new_waiter:1 full_queues:1 reset_mid:1 wake_room:1 claim:1 random:1 random:2 random:3

PE_TESTS     := table_window:1 stream:1 stall_trk:1 stall_set:1 stall_line:1 \
                admit_afull:1 admit_rsp_class:1 admit_snp_class:1 admit_trk:1 admit_slot:1 \
                admit_esc:1 admit_quiesce:1 priority:1 starvation:1 frel_tx:1 frel_ack:1 \
                frel_interlock:1 woke_key:1 woke_past:1 frel_own:1 bad_row:1 undef_rows:1 reset:1 \
                undef_wakes:1 arr_clear:1 lnk_agent_err:1 resend_moved:1 err_new:1 err_woke:1 \
                err_misfit:1 err_plost:1 sf_set_trk:1 wake_pend:1 \
                absent_snoop:1 vic_lost:1 vic_lost_err:1 vic_snooped:1 vic_lost_snoop:1 \
                vic_plost_snoop:1 vic_err_wb:1 plost_snoop_way:1 vic_lost_shared:1 vic_err_read:1 vic_err_lost:1 vic_psn_grant:1 vic_psn_answer:1 \
                vic_snoop_grant:1 vic_snoop_grant_err:1 vic_keep_realloc:1 vic_wb_order:1 \
                vic_grant_parked:1 pin_busy_new:1 pin_busy_replay:1 pin_holder_wait:1 \
                pin_pend_park:1 pin_snoop:1

CSR_TESTS    := access:1 window:1 window:2 reset_access:1 refuse:1 refuse:2 refuse:3 peer_absent:1

LNK_TESTS    := basic:1 full:1 reset:1 reset:2 lost:1 random:1 random:2 random:3

UNIT_RUNS    := $(addprefix cfl.,$(CFL_TESTS)) $(addprefix pe.,$(PE_TESTS)) \
                $(addprefix csr.,$(CSR_TESTS)) $(addprefix lnk.,$(LNK_TESTS))

# Only the benches that the runs name are built
UNIT_BENCHES  = $(sort $(foreach run,$(UNIT_RUNS),$(firstword $(subst ., ,$(run)))))

ifneq ($(wildcard dv/unit/ram/ram.mk),)
include dv/unit/ram/ram.mk
UNIT_RAM     := full reduced
endif

.PHONY: test-unit unit-build-cfl unit-build-pe unit-build-csr unit-build-lnk

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

# A build that fails leaves no binary, so every test of that bench fails
unit-build-cfl unit-build-pe unit-build-csr unit-build-lnk: unit-build-%:
	@mkdir -p $(UNIT_DIR)/$*
	@rm -f $(UNIT_DIR)/$*/obj/Vrw_$*_tb
	@$(VERILATOR) $(UNIT_FLAGS) $(UNIT_DEFS_$*) --top-module rw_$*_tb -Mdir $(UNIT_DIR)/$*/obj \
	  $(UNIT_PKGS) dv/unit/$*/rw_$*_tb.sv > $(UNIT_DIR)/$*/build.log 2>&1 \
	  || { echo "build of the $* bench failed:"; grep -m 10 '%Error' $(UNIT_DIR)/$*/build.log; true; }

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

test-unit:
	@$(if $(UNIT_BENCHES),$(MAKE) --no-print-directory -k $(addprefix unit-build-,$(UNIT_BENCHES)),true)
	@pass=0; fail=0; bad=0; \
	known() { [ -f $(UNIT_KNOWN) ] && grep -qx "$$1" <(sed 's/[[:space:]]*#.*//' $(UNIT_KNOWN)); }; \
	result() { \
	  if [ "$$2" = ok ]; then pass=$$((pass + 1)); echo "PASS $$1"; \
	  else fail=$$((fail + 1)); \
	    if known "$$1"; then echo "FAIL $$1 (known)"; else echo "FAIL $$1"; bad=$$((bad + 1)); fi; \
	  fi; }; \
	for run in $(UNIT_RUNS); do \
	  bench=$${run%%.*}; rest=$${run#*.}; test=$${rest%%:*}; seed=$${rest##*:}; \
	  bin=$(UNIT_DIR)/$$bench/obj/Vrw_$${bench}_tb; \
	  log=$(UNIT_DIR)/$$bench/$$test.$$seed.log; \
	  if [ -x $$bin ]; then \
	    timeout $(UNIT_TIMEOUT) $$bin +TEST=$$test +SEED=$$seed > $$log 2>&1; rc=$$?; \
	  else echo "no binary" > $$log; rc=1; fi; \
	  grep '^FAIL' $$log | head -3; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$test " $$log && ! grep -q '^FAIL' $$log; \
	  then result "$$bench.$$test.$$seed" ok; else result "$$bench.$$test.$$seed" bad; fi; \
	done; \
	for size in $(UNIT_RAM); do \
	  if $(MAKE) --no-print-directory test-ram-$$size > $(UNIT_DIR)/ram_$$size.log 2>&1; \
	  then result "ram.$$size" ok; else tail -5 $(UNIT_DIR)/ram_$$size.log; result "ram.$$size" bad; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$bad -eq 0 ]
