# =============================================================================
# frontctl.mk : timing, registers, pose and AXI read master unit tests
# =============================================================================
FRONTCTL_BUILD   := $(BUILD)/frontctl
FRONTCTL_PKG     := rtl/vgm_pkg.sv
FRONTCTL_COMMON  := rtl/common/vgm_ram_1r1w.sv

FRONTCTL_TIMING_RTL := rtl/timing/vgm_band_sched.sv rtl/timing/vgm_timing_slack.sv \
                       rtl/timing/vgm_timing.sv rtl/checkers/vgm_timing_checker.sv
FRONTCTL_POSE_RTL   := $(FRONTCTL_COMMON) rtl/common/vgm_fifo.sv rtl/pose/vgm_pose_table.sv \
                       rtl/pose/vgm_pose.sv rtl/checkers/vgm_pose_checker.sv \
                       rtl/checkers/vgm_fifo_checker.sv
FRONTCTL_AXI_RTL    := rtl/axi/vgm_axi_rd.sv rtl/checkers/vgm_axi_rd_checker.sv
FRONTCTL_REGS_RTL   := $(wildcard rtl/regs/*.sv) rtl/checkers/vgm_regs_checker.sv

FRONTCTL_TIMING_BIN := $(FRONTCTL_BUILD)/timing/Vvgm_timing
FRONTCTL_POSE_BIN   := $(FRONTCTL_BUILD)/pose/Vvgm_pose
FRONTCTL_AXI_BIN    := $(FRONTCTL_BUILD)/axi/Vvgm_axi_rd
FRONTCTL_REGS_BIN   := $(FRONTCTL_BUILD)/regs/Vvgm_regs
FRONTCTL_CTRL_BIN   := $(FRONTCTL_BUILD)/ctrl/Vvgm_ctrl_harness

TEST_TARGETS += test-frontctl

.PHONY: test-frontctl test-timing test-regs-commit test-ctrl test-pose test-pose-dr1 test-axi-rd
test-frontctl: test-timing test-regs-commit test-ctrl test-pose test-axi-rd

$(FRONTCTL_TIMING_BIN): $(FRONTCTL_PKG) $(FRONTCTL_TIMING_RTL) $(wildcard dv/timing/*) dv/common/tb_common.h
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) --top-module vgm_timing --Mdir $(dir $@) \
	  -CFLAGS -I$(abspath dv/timing) -CFLAGS -I$(abspath dv/common) $(FRONTCTL_PKG) $(FRONTCTL_TIMING_RTL) \
	  $(abspath dv/timing/tb_timing.cpp)

$(FRONTCTL_POSE_BIN): $(FRONTCTL_PKG) $(FRONTCTL_POSE_RTL) $(wildcard dv/pose/*) dv/common/tb_common.h
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) --top-module vgm_pose --Mdir $(dir $@) \
	  -CFLAGS -I$(abspath dv/common) -CFLAGS -I$(abspath dv/pose) $(FRONTCTL_PKG) \
	  $(FRONTCTL_POSE_RTL) $(abspath dv/pose/tb_pose.cpp)

$(FRONTCTL_AXI_BIN): $(FRONTCTL_PKG) $(FRONTCTL_AXI_RTL) $(wildcard dv/axi/*) dv/common/tb_common.h
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) --top-module vgm_axi_rd --Mdir $(dir $@) \
	  -CFLAGS -I$(abspath dv/common) -CFLAGS -I$(abspath dv/axi) $(FRONTCTL_PKG) \
	  $(FRONTCTL_AXI_RTL) $(abspath dv/axi/tb_axi_rd.cpp)

$(FRONTCTL_REGS_BIN): $(FRONTCTL_PKG) $(FRONTCTL_REGS_RTL) dv/regs/tb_regs.cpp dv/backend/tb_util.h \
                      dv/common/tb_common.h sw/include/vgm_regs.h
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) --public-flat-rw --top-module vgm_regs --Mdir $(dir $@) \
	  -CFLAGS -I$(abspath dv/backend) -CFLAGS -I$(abspath dv/common) -CFLAGS -I$(abspath sw/include) \
	  $(FRONTCTL_PKG) $(FRONTCTL_REGS_RTL) $(abspath dv/regs/tb_regs.cpp)

$(FRONTCTL_CTRL_BIN): $(FRONTCTL_PKG) $(FRONTCTL_REGS_RTL) $(FRONTCTL_TIMING_RTL) dv/timing/vgm_ctrl_harness.sv \
                      dv/timing/tb_ctrl.cpp dv/common/tb_common.h sw/include/vgm_regs.h
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) --top-module vgm_ctrl_harness --Mdir $(dir $@) \
	  -CFLAGS -I$(abspath dv/timing) -CFLAGS -I$(abspath dv/common) -CFLAGS -I$(abspath sw/include) \
	  $(FRONTCTL_PKG) $(FRONTCTL_REGS_RTL) $(FRONTCTL_TIMING_RTL) dv/timing/vgm_ctrl_harness.sv \
	  $(abspath dv/timing/tb_ctrl.cpp)

test-timing: $(FRONTCTL_TIMING_BIN)
	$(FRONTCTL_TIMING_BIN) $(SIM_RUN) +cases=dv/tests/cases/timing_scenarios.txt

# Commit sequencer and banks; the access cases run under test-regs
test-regs-commit: $(FRONTCTL_REGS_BIN)
	$(FRONTCTL_REGS_BIN) dv/tests/cases/regs_commit.txt $(SIM_RUN)

# Register block driving both timing units
test-ctrl: $(FRONTCTL_CTRL_BIN)
	$(FRONTCTL_CTRL_BIN) $(SIM_RUN) +seed=7 +frames=60

test-pose: $(FRONTCTL_POSE_BIN)
	$(FRONTCTL_POSE_BIN) $(SIM_RUN) +cases=dv/tests/cases/pose_streams.txt

# Design review DR-1 on its own; test-pose runs it too
test-pose-dr1: $(FRONTCTL_POSE_BIN)
	$(FRONTCTL_POSE_BIN) $(SIM_RUN) +test=dr1

test-axi-rd: $(FRONTCTL_AXI_BIN)
	$(FRONTCTL_AXI_BIN) $(SIM_RUN) +cases=dv/tests/cases/axi_rd_runs.txt
