# =============================================================================
# Makefile : lint, test, elab, model, mutants and flow targets
# =============================================================================
SHELL      := /bin/bash
BUILD      ?= build
VERILATOR  ?= verilator
JOBS       ?= 4

RTL_F      := rtl/vgm_lsr.f
RTL_FILES  := $(shell grep -v '^\s*$$' $(RTL_F))
CHECKERS   := $(wildcard rtl/checkers/*.sv)

# Simulation builds: assertions on, random initial state, warnings reported but
# not fatal because the lint target owns warning policy.
VSIM_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique \
              --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
              -CFLAGS "-O1 -std=c++17" -Irtl
SIM_RUN    := +verilator+rand+reset+2

TEST_TARGETS :=

.PHONY: all lint test elab model mutants perf synth pnr clean
all: lint test elab

include $(sort $(wildcard mk/*.mk))

test:
	@BUILD=$(BUILD) dv/run_tests.sh $(TEST_TARGETS)

clean:
	rm -rf $(BUILD)
