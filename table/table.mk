# =============================================================================
# table.mk
# Transition table assembly and coverage check
# =============================================================================

TABLE_BUILD   := $(BUILD)/table
TABLE_REFUSED := dv/tests/cases/table_refused_row.src

.PHONY: table test-table

table:
	python3 scripts/rw_tblasm.py --out table/rw_table.hex --murphi model/rw_table.m

# The row of TABLE_REFUSED must be rejected with each tracker action that
# keeps a new event's tracker, and accepted without t_hold
test-table:
	@mkdir -p $(TABLE_BUILD)
	@python3 scripts/rw_tblcheck.py --build $(TABLE_BUILD)
	@for trk in alloc+hold wait+hold park+hold alloc; do \
	  sed "s/ alloc+hold / $$trk /" $(TABLE_REFUSED) > $(TABLE_BUILD)/refused_$$trk.src; \
	  python3 scripts/rw_tblasm.py --src $(TABLE_BUILD)/refused_$$trk.src \
	    --out $(TABLE_BUILD)/refused_$$trk.hex > $(TABLE_BUILD)/refused_$$trk.log 2>&1; rc=$$?; \
	  if [ $$trk = alloc ]; then want=0; else want=1; fi; \
	  if [ $$rc -ne $$want ] || { [ $$want = 1 ] && ! grep -q "refused at load" $(TABLE_BUILD)/refused_$$trk.log; }; then \
	    echo "test-table: FAIL, load rule on a row with $$trk: exit $$rc, expected $$want"; \
	    cat $(TABLE_BUILD)/refused_$$trk.log; exit 1; \
	  fi; \
	done; \
	echo "test-table: PASS, load rule refuses alloc, wait and park under hold with save, accepts alloc alone"
