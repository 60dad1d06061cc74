# =============================================================================
# cache.mk : texel cache unit testbench
# =============================================================================
CACHE_BUILD    := $(BUILD)/cache
CACHE_RTL      := rtl/vgm_pkg.sv rtl/common/vgm_ram_1p.sv rtl/common/vgm_ram_1r1w.sv \
                  rtl/common/vgm_fifo.sv rtl/cache/vgm_cache_pkg.sv \
                  rtl/cache/vgm_cache_window.sv rtl/cache/vgm_cache_tag.sv \
                  rtl/cache/vgm_cache_mshr.sv rtl/cache/vgm_cache_fill_buffer.sv \
                  rtl/cache/vgm_cache_queue.sv rtl/cache/vgm_cache_data.sv \
                  rtl/cache/vgm_cache_prefetch_if.sv rtl/cache/vgm_texel_cache.sv
# The unit testbench drives probes through a stand-in for the prefetch engine
CACHE_PREFETCH := dv/cache/vgm_cache_prefetch_standin.sv
CACHE_CHECKERS := rtl/checkers/vgm_fifo_checker.sv $(wildcard rtl/checkers/vgm_cache_*_checker.sv)
CACHE_TB       := dv/cache/tb_cache.cpp
CACHE_TB_VLT   := dv/cache/tb_cache.vlt
CACHE_CASES    := $(sort $(wildcard dv/tests/cases/cache_*.txt))
CACHE_BIN      := $(CACHE_BUILD)/obj/Vvgm_texel_cache

TEST_TARGETS += test-cache

.PHONY: test-cache lint-cache

$(CACHE_BIN): $(CACHE_RTL) $(CACHE_PREFETCH) $(CACHE_CHECKERS) $(CACHE_TB) $(CACHE_TB_VLT)
	@mkdir -p $(CACHE_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) -Mdir $(CACHE_BUILD)/obj --top-module vgm_texel_cache \
	  $(CACHE_TB_VLT) $(CACHE_RTL) $(CACHE_PREFETCH) $(CACHE_CHECKERS) $(abspath $(CACHE_TB)) > $(CACHE_BUILD)/build.log 2>&1 || \
	  (tail -40 $(CACHE_BUILD)/build.log; exit 1)

# Every case runs even after a failure, and the target fails if any did
test-cache: $(CACHE_BIN)
	@if [ -z "$(CACHE_CASES)" ]; then echo "test-cache: no test cases found"; exit 1; fi
	@status=0; \
	for case in $(CACHE_CASES); do \
	  $(CACHE_BIN) $$case $(SIM_RUN) > $(CACHE_BUILD)/$$(basename $$case .txt).log 2>&1; rc=$$?; \
	  head -12 $(CACHE_BUILD)/$$(basename $$case .txt).log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^PASS' $(CACHE_BUILD)/$$(basename $$case .txt).log; then \
	    echo "test-cache: $$case failed"; status=1; \
	  fi; \
	done; \
	exit $$status

lint-cache:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module vgm_texel_cache rtl/cache/vgm_cache_lint.vlt \
	  $(CACHE_RTL) $(CACHE_PREFETCH) $(CACHE_CHECKERS)
