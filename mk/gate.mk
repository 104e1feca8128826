# =============================================================================
# gate.mk
# Gate-level checks of the reduced netlist
# =============================================================================

GATE_BUILD   := $(BUILD)/gate
GATE_NETLIST := $(PNR_BUILD)/rw_ccb/results/asap7/rw_ccb/base/1_2_yosys.v
GATE_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TESTS   ?= flow_rds flow_wb
GATE_SEEDS   ?= 1 7 8
IVERILOG     ?= iverilog
VVP          ?= vvp

.PHONY: gate gate-netlist gate-reset gate-top

gate: gate-reset gate-top

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

# The reduced top is synthesized in a layout work folder of its own, from
# the same config as the unit layouts
gate-netlist:
	@test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "gate: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	@mkdir -p $(PNR_BUILD)/rw_ccb
	$(call pnr_flow,rw_ccb) $(abspath $(GATE_NETLIST)) \
	  >> $(PNR_BUILD)/rw_ccb/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_BUILD)/rw_ccb/flow.log; echo "gate: synthesis failed"; exit 1; }

# -----------------------------------------------------------------------------
# Reset from X in Icarus
# -----------------------------------------------------------------------------

# The platform's RVT models keep their UDP flops and latches here, since
# Icarus runs them as written. They include the clock-gate cell, so the
# project's own model of it is left out.
GATE_RAM_MODELS := $(filter-out %/ICGx1_ASAP7_75t_R.sv,$(shell cat rtl/ram_models.f))

gate-reset: gate-netlist
	@mkdir -p $(GATE_BUILD)/reset
	$(IVERILOG) -g2012 -o $(GATE_BUILD)/reset/rw_gate_reset.vvp -s rw_gate_reset_tb \
	  $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v \
	  $(GATE_RAM_MODELS) $(GATE_NETLIST) dv/gate/rw_gate_reset_tb.sv \
	  > $(GATE_BUILD)/reset/build.log 2>&1 || \
	  { tail -n 30 $(GATE_BUILD)/reset/build.log; echo "gate-reset: build failed"; exit 1; }
	@timeout 1800 $(VVP) -n $(GATE_BUILD)/reset/rw_gate_reset.vvp \
	  > $(GATE_BUILD)/reset/sim.log 2>&1; \
	  echo "exit $$?" >> $(GATE_BUILD)/reset/sim.log; \
	  grep -E "^(ERROR|GATE)" $(GATE_BUILD)/reset/sim.log; \
	  grep -q "^GATE PASS" $(GATE_BUILD)/reset/sim.log && \
	    grep -q "^exit 0$$" $(GATE_BUILD)/reset/sim.log || \
	    { tail -n 5 $(GATE_BUILD)/reset/sim.log; echo "gate-reset: FAIL"; exit 1; }
	@echo "gate-reset: pass"

# -----------------------------------------------------------------------------
# Top-level tests in Verilator
# -----------------------------------------------------------------------------

# Both bridges run as netlists, so the build has no trace port and the trace
# checks stay off. Verilator cannot read UDP tables, so the flops come from
# the flow's own dff.v and dv/gate rather than the SEQ library model. Cell
# models and the netlist are not lint subjects, so their warnings do not stop
# the build. The testbench checks its refused table rows against the load
# rule, so it takes the engine's package.
GATE_TB_CELLS := $(filter-out %SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELLS)/*RVT*.v)) \
                 $(GATE_CELLS)/dff.v $(GATE_CELLS)/empty.v dv/gate/rw_gate_dffhqx4.sv
GATE_TB_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-initial unique --x-assign unique -j $(TB_JOBS) \
                 --timescale 1ns/1ns --top-module rw_tb_top -Idv/tb \
                 -CFLAGS $(TB_OPT) +define+RW_REDUCED +define+RW_TB_GATE

gate-top: gate-netlist
	@mkdir -p $(GATE_BUILD)/top
	$(VERILATOR) $(GATE_TB_FLAGS) --Mdir $(GATE_BUILD)/top -o Vrw_tb_top \
	  rtl/pkg/rw_cfg_pkg.sv rtl/pkg/rw_pkg.sv rtl/pkg/rw_csr_pkg.sv rtl/pe/rw_pe_pkg.sv \
	  -f rtl/ram_models.f $(GATE_TB_CELLS) $(GATE_NETLIST) \
	  dv/tb/rw_tb_pkg.sv dv/tb/rw_tb_top.sv \
	  > $(GATE_BUILD)/top/build.log 2>&1 || \
	  { tail -n 30 $(GATE_BUILD)/top/build.log; echo "gate-top: build failed"; exit 1; }
	@failed=0; \
	for test in $(GATE_TESTS); do \
	  for seed in $(GATE_SEEDS); do \
	    log=$(GATE_BUILD)/top/$$test.$$seed.log; \
	    timeout 3600 $(GATE_BUILD)/top/Vrw_tb_top +test=case \
	      +case=dv/tests/cases/$$test.case +init_seed=$$seed \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
	    echo "exit $$?" >> $$log; \
	    reason=$$(grep -m1 -E 'ERROR|%Error|Assertion|TEST FAIL' $$log | cut -c1-150); \
	    if grep -q "^TEST PASS" $$log && grep -q "^exit 0$$" $$log && [ -z "$$reason" ]; then \
	      echo "PASS gate/$$test.$$seed"; \
	    elif grep -qE "^gate/$$test([[:space:]]|$$)" dv/tb/known_failures.txt; then \
	      echo "FAIL gate/$$test.$$seed (known) $$reason"; \
	    else \
	      echo "FAIL gate/$$test.$$seed $$reason"; \
	      failed=1; \
	    fi; \
	  done; \
	done; \
	[ $$failed -eq 0 ] || { echo "gate-top: FAIL"; exit 1; }
	@echo "gate-top: pass"
