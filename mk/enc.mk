# =============================================================================
# enc.mk : slice encoder unit testbench
# =============================================================================
ENC_BUILD    := $(BUILD)/enc
ENC_BIN      := $(ENC_BUILD)/obj/Venc
ENC_CASES    := $(filter-out %_content.txt $(wildcard dv/tests/cases/enc_psnr_*.txt),$(sort $(wildcard dv/tests/cases/enc_*.txt)))
ENC_TESTS    := $(patsubst dv/tests/cases/%.txt,%,$(ENC_CASES))

ENC_RTL      := rtl/vgm_pkg.sv rtl/common/vgm_ram_1p.sv rtl/common/vgm_ram_1r1w.sv \
                rtl/enc/vgm_enc_pkg.sv rtl/enc/vgm_enc_transform.sv rtl/enc/vgm_enc_group.sv \
                rtl/enc/vgm_enc_rate_ctl.sv rtl/enc/vgm_enc_predict.sv \
                rtl/enc/vgm_enc_quant.sv rtl/enc/vgm_enc_entropy.sv rtl/enc/vgm_enc_bitpack.sv \
                rtl/enc/vgm_enc_rate_buffer.sv rtl/enc/vgm_enc_above_store.sv \
                rtl/enc/vgm_slice_enc.sv
ENC_CHECKERS := rtl/checkers/vgm_slice_enc_checker.sv $(wildcard rtl/checkers/vgm_enc_*_checker.sv)
ENC_TB_SRC   := $(wildcard dv/enc/*.cpp)
# model.mk is read after this file, so its MODEL_SRCS is not yet set here
ENC_MODEL    := $(wildcard dv/model/*.cpp)
ENC_HEADERS  := $(wildcard dv/enc/*.h dv/model/*.h) dv/common/tb_common.h

.PHONY: test-enc enc-build lint-enc
TEST_TARGETS += test-enc

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
$(ENC_BIN): $(ENC_RTL) $(ENC_CHECKERS) $(ENC_TB_SRC) $(ENC_MODEL) $(ENC_HEADERS) dv/enc/tb_slice_enc.vlt
	@mkdir -p $(ENC_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --top-module vgm_slice_enc -Mdir $(ENC_BUILD)/obj -o Venc \
	  -CFLAGS -I$(CURDIR)/dv/enc -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/dv/common \
	  dv/enc/tb_slice_enc.vlt $(ENC_RTL) $(ENC_CHECKERS) $(abspath $(ENC_TB_SRC) $(ENC_MODEL)) \
	  > $(ENC_BUILD)/build.log 2>&1 || { tail -n 40 $(ENC_BUILD)/build.log; exit 1; }

enc-build: $(ENC_BIN)

# -----------------------------------------------------------------------------
# Tests, one per case file
# -----------------------------------------------------------------------------
enc-run-%: $(ENC_BIN)
	@mkdir -p $(ENC_BUILD)/logs
	@$(ENC_BIN) +case=dv/tests/cases/$*.txt +work=$(ENC_BUILD)/work/$* $(SIM_RUN) \
	  > $(ENC_BUILD)/logs/$*.log 2>&1; status=$$?; \
	  grep -E '^(PASS|FAIL)' $(ENC_BUILD)/logs/$*.log || echo "FAIL $* (no result line, status $$status)"; \
	  if [ $$status -ne 0 ]; then tail -n 20 $(ENC_BUILD)/logs/$*.log; fi; \
	  exit $$status

test-enc: $(ENC_BIN)
	@python3 dv/enc/vgm_rate_peak.py || exit 1
	@$(MAKE) --no-print-directory $(KEEP_GOING) -j $(JOBS) $(addprefix enc-run-,$(ENC_TESTS)); status=$$?; \
	  if [ $$status -ne 0 ]; then echo "FAIL test-enc"; exit 1; fi; \
	  echo "PASS test-enc"

# -----------------------------------------------------------------------------
# PSNR of the design's chunks on the codec test set
# -----------------------------------------------------------------------------
# Each case codes every test-set image through the encoder, compares it with
# the model encoder and decodes the design's chunks with the model decoder.
ENC_PSNR_TESTS := enc_psnr_64_8 enc_psnr_64_10 enc_psnr_540_8 enc_psnr_540_10

.PHONY: psnr
psnr: $(ENC_BIN)
	@status=0; \
	for test in $(ENC_PSNR_TESTS); do \
	  $(MAKE) --no-print-directory enc-run-$$test > /dev/null 2>&1 || status=1; \
	  grep -E '^PSNR ' $(ENC_BUILD)/logs/$$test.log || status=1; \
	  grep -qE '^PSNR mean' $(ENC_BUILD)/logs/$$test.log || status=1; \
	  grep -E '^(PASS|FAIL)' $(ENC_BUILD)/logs/$$test.log || { echo "FAIL $$test (no result line)"; status=1; }; \
	done; \
	if [ $$status -ne 0 ]; then echo "FAIL psnr"; exit 1; fi; \
	echo "PASS psnr"

# -----------------------------------------------------------------------------
# Verible with the indentation options the other units use
# -----------------------------------------------------------------------------
ENC_FORMAT := --port_declarations_indentation=indent --named_port_indentation=indent \
              --formal_parameters_indentation=indent --named_parameter_indentation=indent

.PHONY: format-enc
format-enc:
	verible-verilog-format $(ENC_FORMAT) --inplace $(filter rtl/enc/%,$(ENC_RTL)) $(ENC_CHECKERS)

# -----------------------------------------------------------------------------
# Lint of the encoder alone
# -----------------------------------------------------------------------------
# SYNCASYNCNET is waived for the checkers only: their disable iff samples the
# asynchronous reset, which Verilator reports as a synchronous use.
lint-enc:
	$(VERILATOR) --lint-only -Wall rtl/vgm_lint.vlt $(ENC_RTL) --top-module vgm_slice_enc
	$(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET rtl/vgm_lint.vlt $(ENC_RTL) $(ENC_CHECKERS) \
	  --top-module vgm_slice_enc --assert
