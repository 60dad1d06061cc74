# =============================================================================
# backend.mk : line buffer, packer and register block tests, back-end lint
# =============================================================================
BACKEND_BUILD  := $(BUILD)/backend
BACKEND_CASES  := dv/tests/cases
BACKEND_CFLAGS := -CFLAGS -I$(abspath dv/backend) -CFLAGS -I$(abspath dv/common) \
                  -CFLAGS -I$(abspath sw/include)
BACKEND_TB_H   := dv/backend/tb_util.h dv/common/tb_common.h
BACKEND_COMMON := rtl/vgm_pkg.sv rtl/common/vgm_ram_1p.sv rtl/common/vgm_ram_1r1w.sv \
                  rtl/common/vgm_fifo.sv rtl/checkers/vgm_fifo_checker.sv

REGS_RTL    := $(BACKEND_COMMON) $(wildcard rtl/regs/*.sv) rtl/checkers/vgm_regs_checker.sv
PACKER_RTL  := $(BACKEND_COMMON) $(wildcard rtl/packer/*.sv) rtl/checkers/vgm_packer_checker.sv
LINEBUF_RTL := $(BACKEND_COMMON) $(wildcard rtl/linebuf/*.sv) rtl/checkers/vgm_line_buffer_checker.sv

BACKEND_LINT_FILES := rtl/vgm_pkg.sv rtl/common/vgm_ram_1p.sv rtl/common/vgm_ram_1r1w.sv rtl/common/vgm_fifo.sv $(wildcard rtl/regs/*.sv rtl/packer/*.sv \
                      rtl/linebuf/*.sv rtl/pose/*.sv) rtl/checkers/vgm_regs_checker.sv \
                      rtl/checkers/vgm_packer_checker.sv rtl/checkers/vgm_line_buffer_checker.sv \
                      rtl/checkers/vgm_pose_checker.sv rtl/checkers/vgm_fifo_checker.sv

TEST_TARGETS += test-backend

.PHONY: test-backend test-regs test-packer test-line-buffer lint-backend

test-backend: test-regs test-packer test-line-buffer

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
$(BACKEND_BUILD)/regs/Vvgm_regs: $(REGS_RTL) dv/regs/tb_regs.cpp $(BACKEND_TB_H) sw/include/vgm_regs.h
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) $(BACKEND_CFLAGS) --public-flat-rw --top-module vgm_regs \
	  --Mdir $(BACKEND_BUILD)/regs -o Vvgm_regs $(REGS_RTL) dv/regs/tb_regs.cpp

$(BACKEND_BUILD)/packer/Vvgm_packer: $(PACKER_RTL) dv/backend/tb_packer.cpp $(BACKEND_TB_H)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) $(BACKEND_CFLAGS) --top-module vgm_packer \
	  --Mdir $(BACKEND_BUILD)/packer -o Vvgm_packer $(PACKER_RTL) dv/backend/tb_packer.cpp

$(BACKEND_BUILD)/line_buffer/Vvgm_line_buffer: $(LINEBUF_RTL) dv/backend/tb_line_buffer.cpp $(BACKEND_TB_H)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VSIM_FLAGS) $(BACKEND_CFLAGS) --top-module vgm_line_buffer \
	  --Mdir $(BACKEND_BUILD)/line_buffer -o Vvgm_line_buffer $(LINEBUF_RTL) dv/backend/tb_line_buffer.cpp

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
test-regs: $(BACKEND_BUILD)/regs/Vvgm_regs
	$< $(BACKEND_CASES)/regs_access.txt $(SIM_RUN)

test-packer: $(BACKEND_BUILD)/packer/Vvgm_packer
	$< $(BACKEND_CASES)/backend_packer.txt $(SIM_RUN)

test-line-buffer: $(BACKEND_BUILD)/line_buffer/Vvgm_line_buffer
	$< $(BACKEND_CASES)/backend_line_buffer.txt $(SIM_RUN)

# Linted per top. Only the shared package may warn, because a subset of the
# design leaves some of its parameters unused.
lint-backend:
	@for top in vgm_regs vgm_packer vgm_line_buffer vgm_pose; do \
	  $(VERILATOR) --lint-only -Wall -Irtl --top-module $$top $(BACKEND_LINT_FILES) 2>&1 | \
	    grep '^%' | grep -v '^%Error: Exiting' | grep -v 'rtl/vgm_pkg.sv' && exit 1; \
	  echo "lint $$top: clean apart from vgm_pkg.sv"; \
	done; true

# Verible with the indentation options the other units use
BACKEND_FORMAT := --port_declarations_indentation=indent --named_port_indentation=indent \
                  --formal_parameters_indentation=indent --named_parameter_indentation=indent

.PHONY: format-backend
format-backend:
	verible-verilog-format $(BACKEND_FORMAT) --inplace $(wildcard rtl/regs/*.sv rtl/packer/*.sv \
	  rtl/linebuf/*.sv) rtl/checkers/vgm_regs_checker.sv rtl/checkers/vgm_packer_checker.sv \
	  rtl/checkers/vgm_line_buffer_checker.sv
