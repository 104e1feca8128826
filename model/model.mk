# =============================================================================
# model.mk
# Protocol and pipeline model checks with rumur
# =============================================================================

MODEL_BUILD  := $(BUILD)/model
RUMUR        ?= rumur
MODEL_CC     ?= gcc
MODEL_CFLAGS := -O2 -mcx16
MODELS       := rw_msg rw_pipe

# The message model checks deadlock through its liveness property, because
# its request budget ends every run drained with nothing left to fire
MODEL_OPTS_rw_msg  := --threads 2 --deadlock-detection off --bound 36
MODEL_OPTS_rw_pipe := --threads 2

.PHONY: model $(addprefix model-,$(MODELS))

model: $(addprefix model-,$(MODELS))
	@{ echo "# (state, event) pairs reached by model/rw_msg.m, written by make model"; \
	   echo "# '*' stands for every state of the side (the default waiting rows)"; \
	   awk -F'"' '/cover ".*" hit [1-9]/ { print $$2 }' $(MODEL_BUILD)/rw_msg.log | sort -u; \
	 } > model/reached_pairs.txt
	@echo "model: $$(grep -vc '^#' model/reached_pairs.txt) reached pairs written to model/reached_pairs.txt"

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
