# =============================================================================
# model.mk
# Protocol and pipeline model checks with rumur
# =============================================================================

MODEL_BUILD  := $(BUILD)/model
RUMUR        ?= rumur
MODEL_CC     ?= gcc
MODEL_CFLAGS := -O2 -mcx16
MODEL_LIMIT  ?= 300
MODELS       := rw_msg
MODEL_PAIRS  := model/reached_pairs.txt
MODEL_TABLE  := model/rw_table.m

# The message model's request budget ends every run, so any state without an
# enabled rule is a deadlock (its drained end has a rule of its own). The
# pipeline model clocks forever, so a state whose only move is an idle clock
# is its deadlock.
MODEL_OPTS_rw_msg := --threads 2 --deadlock-detection stuck
MODEL_OPTS_pipe   := --threads 2 --deadlock-detection stuttering --pack-state off --set-capacity 536870912

# The message model runs the table image, placed ahead of its own text
MODEL_SRC_rw_msg := $(MODEL_TABLE) model/rw_msg.m

# The pipeline model runs once per size file, placed ahead of its text
MODEL_PIPE_RUNS := rw_pipe_lines rw_pipe_trackers

.PHONY: model model-pipe model-table $(addprefix model-,$(MODELS))

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------

# Every cover of rw_msg is hit once by the census in its start state, so a
# pair is reached when its count is above that of the census cover
model: model-rw_msg
	@awk -F'"' ' \
	  $$1 ~ /cover $$/ && $$3 ~ /^ hit / { split($$3, f, " "); hits[$$2] = f[2] + 0 } \
	  END { \
	    if (!("census" in hits)) { print "model: FAIL, no census count in the rw_msg log" > "/dev/stderr"; exit 1 } \
	    for (k in hits) if (k != "census" && hits[k] > hits["census"]) print k \
	  }' $(MODEL_BUILD)/rw_msg.log > $(MODEL_BUILD)/reached_pairs.tmp
	@{ echo "# (state, event) pairs reached by model/rw_msg.m, written by make model"; \
	   sort $(MODEL_BUILD)/reached_pairs.tmp; \
	 } > $(MODEL_PAIRS)
	@echo "model: $$(grep -vc '^#' $(MODEL_PAIRS)) reached pairs written to $(MODEL_PAIRS)"

# The committed include must be the image of the current table source
model-table:
	@mkdir -p $(MODEL_BUILD)
	@python3 scripts/rw_tblasm.py --out $(MODEL_BUILD)/rw_table.hex \
	  --murphi $(MODEL_BUILD)/rw_table.m >/dev/null
	@cmp -s $(MODEL_BUILD)/rw_table.m $(MODEL_TABLE) || \
	  { echo "model: FAIL, $(MODEL_TABLE) differs from the table source (make table)"; exit 1; }

model-rw_msg: model-table

# -----------------------------------------------------------------------------
# One model
# -----------------------------------------------------------------------------

# Generation, compilation and the run together get MODEL_LIMIT seconds. The
# verifier gets what is left, so a run that does not finish in time fails
# instead of passing undecided.
$(addprefix model-,$(MODELS)): model-%:
	@mkdir -p $(MODEL_BUILD)
	@date +%s > $(MODEL_BUILD)/$*.start
	@command -v $(RUMUR) >/dev/null || { echo "model $*: FAIL, rumur not found"; exit 1; }
	cat $(MODEL_SRC_$*) > $(MODEL_BUILD)/$*.m
	$(RUMUR) $(MODEL_OPTS_$*) $(MODEL_BUILD)/$*.m --output $(MODEL_BUILD)/$*.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@begin=$$(cat $(MODEL_BUILD)/$*.start); start=$$(date +%s); \
	left=$$(( $(MODEL_LIMIT) - start + begin )); \
	if [ $$left -le 0 ]; then echo "model $*: FAIL, built past the $(MODEL_LIMIT) s limit"; exit 1; fi; \
	timeout $$left $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	states=$$(grep -m1 -o '[0-9]* states, [0-9]* rules fired' $(MODEL_BUILD)/$*.log); \
	if [ $$rc -eq 124 ]; then \
	  echo "model $*: FAIL, undecided after $$(( end - start )) s of run, past the $(MODEL_LIMIT) s limit"; \
	  exit 1; \
	fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$*.log; then \
	  echo "model $*: FAIL after $$(( end - start )) s, see $(MODEL_BUILD)/$*.log"; exit 1; \
	fi; \
	echo "model $*: PASS, $$states in $$(( end - start )) s, $$(( end - begin )) s with the build"

# -----------------------------------------------------------------------------
# Pipeline model
# -----------------------------------------------------------------------------

# Both runs share one MODEL_LIMIT, counted from the start of the first
# build. Each size reaches only some of the covers, so a run passes when it
# is decided and its only errors are covers not hit, and every cover must
# be hit by at least one run.
model-pipe:
	@mkdir -p $(MODEL_BUILD)
	@command -v $(RUMUR) >/dev/null || { echo "model-pipe: FAIL, rumur not found"; exit 1; }
	@begin=$$(date +%s); summary=""; \
	for run in $(MODEL_PIPE_RUNS); do \
	  cat model/$$run.m model/rw_pipe.m > $(MODEL_BUILD)/$$run.m; \
	  $(RUMUR) $(MODEL_OPTS_pipe) $(MODEL_BUILD)/$$run.m --output $(MODEL_BUILD)/$$run.c \
	    > $(MODEL_BUILD)/$$run.gen 2>&1 || { cat $(MODEL_BUILD)/$$run.gen; echo "model-pipe: FAIL, rumur rejected $$run"; exit 1; }; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$$run $(MODEL_BUILD)/$$run.c -lpthread \
	    || { echo "model-pipe: FAIL, $$run did not compile"; exit 1; }; \
	  start=$$(date +%s); left=$$(( $(MODEL_LIMIT) - start + begin )); \
	  if [ $$left -le 0 ]; then echo "model-pipe: FAIL, $$run built past the $(MODEL_LIMIT) s limit"; exit 1; fi; \
	  timeout $$left $(MODEL_BUILD)/$$run > $(MODEL_BUILD)/$$run.log 2>&1; rc=$$?; \
	  end=$$(date +%s); log=$(MODEL_BUILD)/$$run.log; \
	  if [ $$rc -eq 124 ]; then \
	    echo "model-pipe: FAIL, $$run undecided after $$(( end - start )) s of run, past the $(MODEL_LIMIT) s limit"; exit 1; \
	  fi; \
	  states=$$(grep -m1 -o '[0-9]* states, [0-9]* rules fired' $$log); \
	  errors=$$(sed -n 's/^[[:space:]]*\([0-9]*\) error(s) found\./\1/p' $$log | tail -n 1); \
	  unhit=$$(grep -c '^[[:space:]]*cover ".*" not hit' $$log); \
	  if [ -z "$$states" ] || [ $$rc -gt 1 ] || grep -q 'error trace' $$log || \
	     { [ -n "$$errors" ] && [ "$$errors" -ne "$$unhit" ]; } || \
	     { [ -z "$$errors" ] && ! grep -q 'No error found' $$log; }; then \
	    echo "model-pipe: FAIL, $$run after $$(( end - start )) s, see $$log"; exit 1; \
	  fi; \
	  summary="$$summary $$run: $$states in $$(( end - start )) s;"; \
	done; \
	covers=$$(for run in $(MODEL_PIPE_RUNS); do \
	  sed -n 's/^[[:space:]]*cover "\(.*\)" \(hit\|not hit\).*/\2|\1/p' $(MODEL_BUILD)/$$run.log; done); \
	total=$$(cut -d'|' -f2 <<< "$$covers" | sort -u | grep -c .); \
	missed=$$(comm -23 <(cut -d'|' -f2 <<< "$$covers" | sort -u) \
	                   <(grep '^hit|' <<< "$$covers" | cut -d'|' -f2 | sort -u)); \
	if [ $$total -eq 0 ]; then echo "model-pipe: FAIL, no cover in the logs"; exit 1; fi; \
	if [ -n "$$missed" ]; then echo "model-pipe: FAIL, covers hit by no run:"; echo "$$missed"; exit 1; fi; \
	echo "model-pipe: PASS,$$summary $$total covers hit, $$(( $$(date +%s) - begin )) s with the builds"
