# =============================================================================
# table.mk
# Transition table assembly and coverage check
# =============================================================================

TABLE_BUILD   := $(BUILD)/table
TABLE_REFUSED := dv/tests/cases/table_refused_row.src
TABLE_KINDS   := dv/tests/cases/table_refused_kinds.src

.PHONY: table test-table

table:
	python3 scripts/rw_tblasm.py --out table/rw_table.hex --murphi model/rw_table.m

# The row of TABLE_REFUSED must be rejected with each tracker action that
# keeps a new event's tracker, and accepted without t_hold. Each row of
# TABLE_KINDS marked refuse must be rejected and each marked accept taken.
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
	grep -v '^#' $(TABLE_KINDS) > $(TABLE_BUILD)/kinds_head.src; \
	rows=0; \
	while read -r mark row; do \
	  rows=$$((rows + 1)); \
	  { cat $(TABLE_BUILD)/kinds_head.src; echo "$$row"; } > $(TABLE_BUILD)/kind_$$rows.src; \
	  python3 scripts/rw_tblasm.py --src $(TABLE_BUILD)/kind_$$rows.src \
	    --out $(TABLE_BUILD)/kind_$$rows.hex > $(TABLE_BUILD)/kind_$$rows.log 2>&1; rc=$$?; \
	  if [ $$mark = '#refuse' ]; then want=1; else want=0; fi; \
	  if [ $$rc -ne $$want ] || { [ $$want = 1 ] && ! grep -q "refused at load" $(TABLE_BUILD)/kind_$$rows.log; }; then \
	    echo "test-table: FAIL, load rule on '$$row' of $(TABLE_KINDS): exit $$rc, expected $$want"; \
	    cat $(TABLE_BUILD)/kind_$$rows.log; exit 1; \
	  fi; \
	done < <(grep -E '^#(refuse|accept) ' $(TABLE_KINDS)); \
	if [ $$rows -ne 33 ]; then echo "test-table: FAIL, $$rows rows of $(TABLE_KINDS) read, expected 33"; exit 1; fi; \
	echo "test-table: PASS, load rule refuses alloc, wait and park under hold with save, accepts alloc alone, and refuses and accepts the $$rows rows of each kind"
