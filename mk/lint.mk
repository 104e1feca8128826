# =============================================================================
# lint.mk
# Verilator and slang lint of each shipped build
# =============================================================================

LINT_BUILDS := rw_ccb rw_ccb_reduced

.PHONY: lint $(addprefix lint-,$(LINT_BUILDS))

lint: $(addprefix lint-,$(LINT_BUILDS))

$(addprefix lint-,$(LINT_BUILDS)): lint-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall --top-module rw_ccb \
	  mk/lint_waivers.vlt -f rtl/$*.f -f rtl/ram_models.f
	$(SLANG) --quiet --top rw_ccb -f rtl/$*.f -f rtl/ram_models.f
	@echo "lint $*: clean"
