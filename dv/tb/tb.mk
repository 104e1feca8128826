# =============================================================================
# tb.mk
# Top-level testbench build and tests
# =============================================================================

TB_BUILD  := $(BUILD)/tb
TB_SETS   ?= reduced full reduced_s3
TB_JOBS   ?= 2
TB_OPT    ?= -O1

TB_SRCS   := dv/tb/rw_tb.vlt dv/tb/rw_tb_pkg.sv dv/tb/rw_tb_top.sv
TB_DEPS   := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.vlt rtl/*.f rtl/*/*.sv)

# Every flop and memory starts from zero, or from random values with
# +verilator+rand+reset+2 at run time (a test line's +init_seed). Output
# files are never merged, so that a one-line RTL change recompiles only the
# few files it touches and the rest come from the object cache.
TB_FLAGS  := --binary --timing --assert -Wall -j $(TB_JOBS) --output-groups 0 -O2 \
             --x-assign unique --x-initial unique \
             --timescale 1ns/1ns --top-module rw_tb_top -Idv/tb \
             -CFLAGS $(TB_OPT)

# Sets named _s3 build the three-socket system
TB_DEFS_reduced    := +define+RW_REDUCED
TB_DEFS_full       :=
TB_DEFS_reduced_s3 := +define+RW_REDUCED +define+RW_TB_S3
TB_DEFS_full_s3    := +define+RW_TB_S3

.PHONY: test-top tb-build

tb-build: $(foreach set,$(TB_SETS),$(TB_BUILD)/$(set)/Vrw_tb_top)

$(TB_BUILD)/%/Vrw_tb_top: $(TB_DEPS)
	@mkdir -p $(TB_BUILD)/$*
	$(VERILATOR) $(TB_FLAGS) --Mdir $(TB_BUILD)/$* -o Vrw_tb_top \
	  $(TB_DEFS_$*) -f rtl/rw_ccb_trace.f -f rtl/ram_models.f $(TB_SRCS) \
	  > $(TB_BUILD)/$*/build.log 2>&1 || { tail -n 40 $(TB_BUILD)/$*/build.log; exit 1; }

test-top: tb-build
	@TB_JOBS=$(TB_JOBS) dv/tb/rw_tb_run.sh $(TB_BUILD) $(TB_SETS)
