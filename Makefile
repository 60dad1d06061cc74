# =============================================================================
# Makefile : lint, test, elab, model, mutants and flow targets
# =============================================================================
SHELL      := /bin/bash
BUILD      ?= build
VERILATOR  ?= verilator
JOBS       ?= $(shell nproc)
COVERAGE   ?= 0

RTL_F      := rtl/vgm_lsr.f
RTL_FILES  := $(shell grep -v '^\s*$$' $(RTL_F))
CHECKERS   := $(wildcard rtl/checkers/*.sv)

# Simulation builds: assertions on, random initial state, warnings reported but
# not fatal because the lint target owns warning policy. The evaluation code is
# compiled at -O1, since -O2 simulated the texel cache no faster and took 50%
# longer to build, and the code run once at start at -O0.
VSIM_OPT   ?= OPT_FAST=-O1 OPT_SLOW= OPT_GLOBAL=-O1

# Compiler cache. The builds of one run share a cache keyed on the compiled
# text, so an identical model, runtime or testbench file compiles once (the
# mutant copies rebuild mostly unchanged models). The cache sits in the build
# folder and paths under the source folder are made relative, so the copies
# under it hit too. OBJECT_CACHE= builds without it.
OBJECT_CACHE ?= $(shell command -v ccache)
ifneq ($(OBJECT_CACHE),)
VSIM_OPT   += OBJCACHE=$(OBJECT_CACHE)
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif
VSIM_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique \
              --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
              -CFLAGS -std=c++17 $(addprefix -MAKEFLAGS ,$(VSIM_OPT)) -Irtl
SIM_RUN    := +verilator+rand+reset+2

# Case lists run on after a failure. Mutants clear it, since a copy is killed
# by its first failing case.
KEEP_GOING ?= -k

# Coverage builds (COVERAGE=1) add line and user coverage and write one data
# file per model into COVERAGE_DATA. Long generated functions are split and
# every file is compiled alone, because the top registers its 56,000 points in
# one function that the compiler had not finished after 43 minutes.
COVERAGE_DIR    := dv/coverage
COVERAGE_POINTS := rtl/checkers/vgm_cover_points.sv
COVERAGE_DATA   ?= $(BUILD)/coverage-data/other
ifeq ($(COVERAGE),1)
VSIM_FLAGS += --coverage-line --coverage-user --output-split-cfuncs 1000 --output-groups 0 \
              $(COVERAGE_DIR)/vgm_coverage_dump.sv $(abspath $(COVERAGE_DIR)/vgm_coverage_dump.cpp) \
              $(COVERAGE_POINTS)
SIM_RUN    += +verilator+coverage+file+$(COVERAGE_DATA)/coverage.dat
endif

# One run of the test list, on coverage builds of their own, gives both the
# results and the data that make coverage reports
TEST_BUILD   := $(BUILD)/test
TEST_TARGETS :=

.PHONY: all lint test elab model mutants perf synth pnr clean
all: lint test elab

include $(sort $(wildcard mk/*.mk))

# Targets start longest first, so that the last to finish are short ones
TEST_FIRST   := test-top test-cache test-enc test-coord test-frontctl

test:
	@BUILD=$(TEST_BUILD) COVERAGE=1 dv/run_tests.sh $(filter $(TEST_TARGETS),$(TEST_FIRST)) \
	  $(filter-out $(TEST_FIRST),$(TEST_TARGETS))

clean:
	rm -rf $(BUILD)
