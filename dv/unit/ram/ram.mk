# =============================================================================
# ram.mk
# RAM wrapper and clock-gate testbenches
# =============================================================================

RAM_TB_SRCS := rtl/pkg/rw_cfg_pkg.sv rtl/pkg/rw_pkg.sv \
  rtl/ram/rw_ram_pkg.sv rtl/ram/rw_ram_sp_macro.sv rtl/ram/rw_ram_1r1w_macro.sv \
  rtl/ram/rw_ram_sp.sv rtl/ram/rw_ram_1r1w.sv \
  dv/unit/ram/rw_ram_chk_sp.sv dv/unit/ram/rw_ram_chk_1r1w.sv \
  dv/unit/ram/rw_ram_tb.sv

RAM_TB_FLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 --top-module rw_ram_tb

.PHONY: test-ram test-ram-full test-ram-reduced test-cg

test-ram: test-ram-full test-ram-reduced

# The gate bench runs with either size, as the wrapper has no size
test-ram-full test-ram-reduced: test-ram-%: test-cg
	@mkdir -p $(BUILD)/unit/ram/$*
	$(VERILATOR) $(RAM_TB_FLAGS) $(if $(filter reduced,$*),+define+RW_REDUCED) \
	  -Mdir $(BUILD)/unit/ram/$* $(RAM_TB_SRCS) -f rtl/ram_models.f \
	  > $(BUILD)/unit/ram/$*/build.log 2>&1 \
	  || { tail -20 $(BUILD)/unit/ram/$*/build.log; exit 1; }
	$(BUILD)/unit/ram/$*/Vrw_ram_tb +seed=$(SEED) | tee $(BUILD)/unit/ram/$*/run.log
	@grep -q '^PASS rw_ram_tb' $(BUILD)/unit/ram/$*/run.log

CG_TB_SRCS  := rtl/ram/rw_cg.sv rtl/ram/macros/ICGx1_ASAP7_75t_R.sv dv/unit/ram/rw_cg_tb.sv
CG_TB_FLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 --top-module rw_cg_tb

test-cg:
	@mkdir -p $(BUILD)/unit/cg
	$(VERILATOR) $(CG_TB_FLAGS) -Mdir $(BUILD)/unit/cg $(CG_TB_SRCS) \
	  > $(BUILD)/unit/cg/build.log 2>&1 || { tail -20 $(BUILD)/unit/cg/build.log; exit 1; }
	$(BUILD)/unit/cg/Vrw_cg_tb +seed=$(SEED) | tee $(BUILD)/unit/cg/run.log
	@grep -q '^PASS rw_cg_tb' $(BUILD)/unit/cg/run.log
