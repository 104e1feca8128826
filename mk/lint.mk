# =============================================================================
# lint.mk
# Verilator and slang lint of the shipped and verification builds
# =============================================================================

# The shipped builds, and the verification builds with the trace port
LINT_BUILDS := rw_ccb rw_ccb_reduced rw_ccb_trace rw_ccb_trace_reduced

LINT_ARGS_rw_ccb               := -f rtl/rw_ccb.f
LINT_ARGS_rw_ccb_reduced       := -f rtl/rw_ccb_reduced.f
LINT_ARGS_rw_ccb_trace         := -f rtl/rw_ccb_trace.f
LINT_ARGS_rw_ccb_trace_reduced := -DRW_REDUCED -f rtl/rw_ccb_trace.f

.PHONY: lint $(addprefix lint-,$(LINT_BUILDS))

lint: $(addprefix lint-,$(LINT_BUILDS))

$(addprefix lint-,$(LINT_BUILDS)): lint-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module rw_ccb \
	  mk/lint_waivers.vlt $(LINT_ARGS_$*) -f rtl/ram_models.f
	$(SLANG) --quiet --top rw_ccb $(LINT_ARGS_$*) -f rtl/ram_models.f
	@echo "lint $*: clean"
