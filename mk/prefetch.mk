# =============================================================================
# prefetch.mk : prefetch engine unit testbench
# =============================================================================
PREFETCH_BUILD    := $(BUILD)/prefetch
PREFETCH_RTL      := rtl/vgm_pkg.sv rtl/cache/vgm_cache_pkg.sv rtl/cache/vgm_cache_prefetch_pkg.sv rtl/common/vgm_fifo.sv \
                     rtl/common/vgm_ram_1r1w.sv rtl/cache/vgm_cache_prefetch_unpin.sv rtl/cache/vgm_cache_prefetch_walk.sv \
                     rtl/cache/vgm_cache_prefetch.sv
PREFETCH_CHECKERS := rtl/checkers/vgm_fifo_checker.sv rtl/checkers/vgm_cache_prefetch_checker.sv
PREFETCH_TB       := dv/prefetch/tb_prefetch.cpp
PREFETCH_TB_VLT   := dv/prefetch/tb_prefetch.vlt
PREFETCH_CASES    := $(sort $(wildcard dv/tests/cases/prefetch_*.txt))
PREFETCH_BIN      := $(PREFETCH_BUILD)/obj/Vvgm_cache_prefetch

TEST_TARGETS += test-prefetch

.PHONY: test-prefetch lint-prefetch

$(PREFETCH_BIN): $(PREFETCH_RTL) $(PREFETCH_CHECKERS) $(PREFETCH_TB) $(PREFETCH_TB_VLT) dv/common/tb_common.h
	@mkdir -p $(PREFETCH_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) -CFLAGS -I$(abspath dv/common) -Mdir $(PREFETCH_BUILD)/obj --top-module vgm_cache_prefetch \
	  $(PREFETCH_TB_VLT) $(PREFETCH_RTL) $(PREFETCH_CHECKERS) $(abspath $(PREFETCH_TB)) \
	  > $(PREFETCH_BUILD)/build.log 2>&1 || (tail -40 $(PREFETCH_BUILD)/build.log; exit 1)

# Every case runs even after a failure, and the target fails if any did
test-prefetch: $(PREFETCH_BIN)
	@status=0; \
	if [ -z "$(PREFETCH_CASES)" ]; then echo "test-prefetch: no cases"; exit 1; fi; \
	for case in $(PREFETCH_CASES); do \
	  log=$(PREFETCH_BUILD)/$$(basename $$case .txt).log; \
	  $(PREFETCH_BIN) $$case $(SIM_RUN) > $$log 2>&1; rc=$$?; \
	  grep -E '^(case|PASS|FAIL|probes|unpins|turns|lines|flip first|row entry|line |%Error)' $$log | head -40; \
	  if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log; then \
	    echo "test-prefetch: $$case failed"; status=1; \
	  fi; \
	done; \
	exit $$status

lint-prefetch:
	$(VERILATOR) --lint-only -Wall --assert -Irtl rtl/vgm_lint.vlt $(PREFETCH_TB_VLT) \
	  --top-module vgm_cache_prefetch $(PREFETCH_RTL) $(PREFETCH_CHECKERS)
	slang --top vgm_cache_prefetch $(PREFETCH_RTL) $(PREFETCH_CHECKERS) --error-limit=50

# =============================================================================
# Probe reference testbench
# =============================================================================
PREFETCH_REF_BUILD := $(BUILD)/prefetch_ref
PREFETCH_REF_TB    := dv/prefetch/tb_prefetch_ref.cpp
PREFETCH_REF_HDR   := dv/prefetch/tb_prefetch_ref.h dv/prefetch/tb_prefetch_ref_model.h \
                      dv/prefetch/tb_prefetch_ref_stimulus.h
PREFETCH_REF_CASES := $(sort $(wildcard dv/tests/cases/prefetch_ref_*.txt))
PREFETCH_REF_BIN   := $(PREFETCH_REF_BUILD)/obj/Vvgm_cache_prefetch

# The reference cases share the prefix of the unit cases but not their format
PREFETCH_CASES := $(filter-out $(PREFETCH_REF_CASES),$(PREFETCH_CASES))

.PHONY: test-prefetch-ref

TEST_TARGETS += test-prefetch-ref

$(PREFETCH_REF_BIN): $(PREFETCH_RTL) $(PREFETCH_CHECKERS) $(PREFETCH_REF_TB) $(PREFETCH_REF_HDR) \
                     $(PREFETCH_TB_VLT) dv/common/tb_common.h
	@mkdir -p $(PREFETCH_REF_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) -CFLAGS -I$(abspath dv/common) -Mdir $(PREFETCH_REF_BUILD)/obj --top-module vgm_cache_prefetch \
	  $(PREFETCH_TB_VLT) $(PREFETCH_RTL) $(PREFETCH_CHECKERS) $(abspath $(PREFETCH_REF_TB)) \
	  > $(PREFETCH_REF_BUILD)/build.log 2>&1 || (tail -40 $(PREFETCH_REF_BUILD)/build.log; exit 1)

# Every case runs even after a failure, and the target fails if any did
test-prefetch-ref: $(PREFETCH_REF_BIN)
	@status=0; \
	if [ -z "$(PREFETCH_REF_CASES)" ]; then echo "test-prefetch-ref: no cases"; exit 1; fi; \
	for case in $(PREFETCH_REF_CASES); do \
	  log=$(PREFETCH_REF_BUILD)/$$(basename $$case .txt).log; \
	  $(PREFETCH_REF_BIN) $$case $(SIM_RUN) > $$log 2>&1; rc=$$?; \
	  grep -E '^(case|PASS|FAIL|lines|line_repeats|probes|flips|segments_|errors|%Error)' $$log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log; then \
	    echo "test-prefetch-ref: $$case failed"; status=1; \
	  fi; \
	done; \
	exit $$status
