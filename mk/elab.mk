# =============================================================================
# elab.mk
# Yosys elaboration checks of the whole design
# =============================================================================

.PHONY: elab

elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	@echo "elab: no latch, loop, undriven or multiply driven net"
