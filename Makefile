# =============================================================================
# Makefile
# Lint, elaboration, tests, models, synthesis, layout
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
SEED       ?= 1

export BUILD VERILATOR SLANG YOSYS SEED

# Verilator's C++ objects go through ccache when it is installed. The cache
# sits in the build folder, so it works with an empty HOME, and a mutant copy
# inherits the absolute path and shares the objects of the base build.
OBJCACHE          ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
CCACHE_SLOPPINESS ?= pch_defines,time_macros

export OBJCACHE CCACHE_DIR CCACHE_SLOPPINESS

.PHONY: all lint elab test model synth pnr gate mutants regress eqy coverage clean

all: lint elab test

include mk/lint.mk
include mk/elab.mk
include table/table.mk
include sw/regs.mk
include dv/unit/unit.mk
include dv/tb/tb.mk
include model/model.mk
include mk/one.mk
include mk/regress.mk
include mk/synth.mk
include mk/pnr.mk
include mk/gate.mk
include mk/eqy.mk
include mk/mutants.mk
include mk/formal.mk
include mk/coverage.mk

test: test-table test-regs test-unit test-top

clean:
	rm -rf $(BUILD)
