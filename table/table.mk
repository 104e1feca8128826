# =============================================================================
# table.mk
# Transition table assembly and coverage check
# =============================================================================

TABLE_BUILD := $(BUILD)/table

.PHONY: table test-table

table:
	python3 scripts/rw_tblasm.py --out table/rw_table.hex --murphi model/rw_table.m

test-table:
	@mkdir -p $(TABLE_BUILD)
	@python3 scripts/rw_tblcheck.py --build $(TABLE_BUILD)
