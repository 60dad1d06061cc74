# =============================================================================
# top.mk : top-level Verilator testbench, CI tests and performance run
# =============================================================================
TOP_BUILD    := $(BUILD)/top
TOP_BIN      := $(TOP_BUILD)/obj/Vtop
TOP_SELFTEST := $(TOP_BUILD)/tb_selftest
TOP_CASES    := dv/tests/cases
TOP_TESTS    := e2e decode misses backpressure outside reset pose mesh_swap flip frame_crc mesh_error \
                flip_random poison column_walk live_rate disabled_pose blanking72 mesh_tear reset_seq \
                stall_queue stall_bound corner_commit reconfig flip_window miss_irq deadline_flip \
                deadline_start deadline_flip_wide
TOP_TESTS    += reset_first reset_fills flip_recycle miss_recovery flip_lead_default pitch_rollover
TOP_TESTS    += poison_missed size_rollover
TOP_TESTS    += axil_read_order rollover_epoch disable_pose flip_rearm flip_rearm_window flip_rearm_window_error
TOP_TESTS    += flip_arm_edge flip_rearm_random flip_rearm_random_single flip_rearm_random_long
TOP_TESTS    += flip_replace_rearm flip_replace_rearm_random restart_window_pose
TOP_TESTS    += restart_lone_eye restart_lone_eye_pair restart_lone_eye_four_bands flip_rearm_random_one
TOP_TESTS    += restart_mesh_rows restart_mesh_random restart_mesh_random_tall restart_mesh_random_wide \
                restart_mesh_slow

# Tests outside make test. TOP_OPEN holds tests that fail on this release
# (known issues), and flip_warm counts pairs on the statistics port, so it
# runs on the performance build. The flip_rearm_window tests run there again,
# where their arming is checked against the first pair at the cache.
TOP_OPEN       := misses_last_line restart_mesh_slow_long
TOP_STATS_RUNS := flip_warm flip_rearm_window flip_rearm_window_error

TOP_TB_SRC    := $(filter-out dv/tb/tb_selftest.cpp,$(wildcard dv/tb/*.cpp))
TOP_HARNESS   := $(filter-out dv/tb/tb_main.cpp dv/tb/tb_tests%.cpp,$(TOP_TB_SRC))
TOP_MODEL_SRC := $(wildcard dv/model/*.cpp)
TOP_HEADERS   := $(wildcard dv/tb/*.h dv/model/*.h)

# A coverage build names the cover points in its flags already
TOP_CHECKERS  := $(filter-out $(VSIM_FLAGS),$(CHECKERS))

.PHONY: test-top top-build top-selftest perf
TEST_TARGETS += test-top

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
$(TOP_BIN): $(RTL_FILES) $(CHECKERS) $(TOP_TB_SRC) $(TOP_MODEL_SRC) $(TOP_HEADERS)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module vgm_lsr_top -Mdir $(TOP_BUILD)/obj -o Vtop \
	  -CFLAGS -I$(CURDIR)/dv/tb -CFLAGS -I$(CURDIR)/dv/model \
	  -f $(RTL_F) $(TOP_CHECKERS) $(abspath $(TOP_TB_SRC) $(TOP_MODEL_SRC)) > $(TOP_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(TOP_BUILD)/build.log; exit 1; }

# Components against a behavioral device, without the RTL
$(TOP_SELFTEST): dv/tb/tb_selftest.cpp $(TOP_HARNESS) $(TOP_MODEL_SRC) $(TOP_HEADERS)
	@mkdir -p $(TOP_BUILD)
	g++ -std=c++17 -O1 -Wall -Idv/tb -Idv/model -o $@ dv/tb/tb_selftest.cpp $(TOP_HARNESS) $(TOP_MODEL_SRC)

top-build: $(TOP_BIN)

top-selftest: $(TOP_SELFTEST)
	$(TOP_SELFTEST) > $(TOP_BUILD)/selftest.log 2>&1 || { grep -E 'WRONG|FAIL' $(TOP_BUILD)/selftest.log; exit 1; }
	@tail -n 1 $(TOP_BUILD)/selftest.log

# -----------------------------------------------------------------------------
# Tests at programmed 256x256 timing
# -----------------------------------------------------------------------------
# The CI case of reconfig runs fewer reconfigurations; RECONFIGS=500 runs the full count
RECONFIGS ?= 0

top-run-%: $(TOP_BIN)
	@mkdir -p $(TOP_BUILD)/logs
	@$(TOP_BIN) +test=$* +case=$(TOP_CASES)/top_$*.txt +work=$(TOP_BUILD)/work/$* +count=$(RECONFIGS) $(SIM_RUN) \
	  > $(TOP_BUILD)/logs/$*.log 2>&1; \
	  status=$$?; times > $(TOP_BUILD)/logs/$*.times; grep -E '^(PASS|FAIL)' $(TOP_BUILD)/logs/$*.log || echo "FAIL $* (no result line, status $$status)"; \
	  exit $$status

# Runs start longest first, so that the last to finish are short ones
TOP_FIRST := reconfig stall_bound flip_window corner_commit flip_random mesh_tear live_rate e2e
TOP_ORDER := $(filter $(TOP_TESTS),$(TOP_FIRST)) $(filter-out $(TOP_FIRST),$(TOP_TESTS))

test-top: top-selftest $(TOP_BIN)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix top-run-,$(TOP_ORDER)); status=$$?; \
	  if [ $$status -ne 0 ]; then echo "test-top: failures, logs in $(TOP_BUILD)/logs"; fi; exit $$status

# -----------------------------------------------------------------------------
# Full-size run, outside CI
# -----------------------------------------------------------------------------
# PERF_LINES limits the run to its first lines. PERF_STATS=1 builds with the
# statistics port (VGM_STATS), which clocks per pair needs. PERF_CASE=perf_rot0
# runs the unrotated scenario.
PERF_CASE  ?= perf
PERF_LINES ?= 0
PERF_STATS ?= 0
PERF_BIN   := $(if $(filter 1,$(PERF_STATS)),$(TOP_BUILD)/stats/Vtop,$(TOP_BIN))

$(TOP_BUILD)/stats/Vtop: $(RTL_FILES) $(CHECKERS) $(TOP_TB_SRC) $(TOP_MODEL_SRC) $(TOP_HEADERS)
	@mkdir -p $(TOP_BUILD)/stats
	$(VERILATOR) $(VSIM_FLAGS) +define+VGM_STATS --top-module vgm_lsr_top -Mdir $(TOP_BUILD)/stats -o Vtop \
	  -CFLAGS -DVGM_TOP_STATS -CFLAGS -I$(CURDIR)/dv/tb -CFLAGS -I$(CURDIR)/dv/model \
	  -f $(RTL_F) $(TOP_CHECKERS) $(abspath $(TOP_TB_SRC) $(TOP_MODEL_SRC)) > $(TOP_BUILD)/stats/build.log 2>&1 \
	  || { tail -n 40 $(TOP_BUILD)/stats/build.log; exit 1; }

perf: $(PERF_BIN)
	@mkdir -p $(TOP_BUILD)/logs
	set -o pipefail; $(PERF_BIN) +test=perf +case=$(TOP_CASES)/top_$(PERF_CASE).txt +lines=$(PERF_LINES) \
	  +work=$(TOP_BUILD)/work/$(PERF_CASE) $(SIM_RUN) \
	  | tee $(TOP_BUILD)/logs/$(PERF_CASE).log

.PHONY: test-top-open test-top-stats
test-top-open: $(if $(strip $(TOP_OPEN)),$(TOP_BIN))
ifeq ($(strip $(TOP_OPEN)),)
	@echo "test-top-open: no open tests"
else
	@$(MAKE) --no-print-directory -k $(addprefix top-run-,$(TOP_OPEN))
endif

test-top-stats: $(TOP_BUILD)/stats/Vtop
	@$(MAKE) --no-print-directory -k TOP_BIN=$(TOP_BUILD)/stats/Vtop $(addprefix top-run-,$(TOP_STATS_RUNS))
