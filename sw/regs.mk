# =============================================================================
# regs.mk
# Register header check against the packages
# =============================================================================

PYTHON ?= python3

.PHONY: test-regs

test-regs:
	$(PYTHON) scripts/rw_regcheck.py
