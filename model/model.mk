# =============================================================================
# model.mk
# Protocol and pipeline model checks with rumur
# =============================================================================

MODEL_BUILD  := $(BUILD)/model
RUMUR        ?= rumur
MODEL_CC     ?= gcc
MODEL_CFLAGS := -O2 -mcx16
MODELS       := rw_msg rw_pipe
MODEL_PAIRS  := model/reached_pairs.txt

# The message model's request budget ends every run, so any state without an
# enabled rule is a deadlock (its drained end has a rule of its own). The
# pipeline model clocks forever, so a state whose only move is an idle clock
# is its deadlock.
MODEL_OPTS_rw_msg  := --threads 2 --deadlock-detection stuck
MODEL_OPTS_rw_pipe := --threads 2 --deadlock-detection stuttering

.PHONY: model $(addprefix model-,$(MODELS))

# -----------------------------------------------------------------------------
# Reached pairs
# -----------------------------------------------------------------------------

# Every cover of rw_msg is hit once by the census in its start state, so a
# pair is reached when its count is above that of the census cover
model: $(addprefix model-,$(MODELS))
	@awk -F'"' ' \
	  $$1 ~ /cover $$/ && $$3 ~ /^ hit / { split($$3, f, " "); hits[$$2] = f[2] + 0 } \
	  END { \
	    if (!("census" in hits)) { print "model: FAIL, no census count in the rw_msg log" > "/dev/stderr"; exit 1 } \
	    for (k in hits) if (k != "census" && hits[k] > hits["census"]) print k \
	  }' $(MODEL_BUILD)/rw_msg.log > $(MODEL_BUILD)/reached_pairs.tmp
	@{ echo "# (state, event) pairs reached by model/rw_msg.m, written by make model"; \
	   echo "# '*' stands for every state of the side (the default waiting rows)"; \
	   sort $(MODEL_BUILD)/reached_pairs.tmp; \
	 } > $(MODEL_PAIRS)
	@echo "model: $$(grep -vc '^#' $(MODEL_PAIRS)) reached pairs written to $(MODEL_PAIRS)"

# -----------------------------------------------------------------------------
# One model
# -----------------------------------------------------------------------------

$(addprefix model-,$(MODELS)): model-%:
	@mkdir -p $(MODEL_BUILD)
	@command -v $(RUMUR) >/dev/null || { echo "model $*: FAIL, rumur not found"; exit 1; }
	@test -f model/$*.m || { echo "model $*: FAIL, model/$*.m is missing"; exit 1; }
	$(RUMUR) $(MODEL_OPTS_$*) model/$*.m --output $(MODEL_BUILD)/$*.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@start=$$(date +%s); \
	$(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	states=$$(grep -m1 -o '[0-9]* states, [0-9]* rules fired' $(MODEL_BUILD)/$*.log); \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$*.log; then \
	  echo "model $*: FAIL after $$secs s, see $(MODEL_BUILD)/$*.log"; exit 1; \
	fi; \
	echo "model $*: PASS, $$states in $$secs s"
