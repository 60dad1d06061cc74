# =============================================================================
# filter.mk : bilinear filter unit testbench
# =============================================================================
FILTER_BUILD    := $(BUILD)/filter
FILTER_RTL      := rtl/vgm_pkg.sv rtl/common/vgm_fifo.sv rtl/filter/vgm_filter.sv
FILTER_CHECKERS := rtl/checkers/vgm_fifo_checker.sv rtl/checkers/vgm_filter_checker.sv
FILTER_TB       := dv/filter/tb_filter.cpp
FILTER_TB_H     := dv/common/tb_common.h
FILTER_CASES    := $(sort $(wildcard dv/tests/cases/filter_*.txt))
FILTER_BIN      := $(FILTER_BUILD)/obj/Vvgm_filter

TEST_TARGETS += test-filter

.PHONY: test-filter lint-filter

$(FILTER_BIN): $(FILTER_RTL) $(FILTER_CHECKERS) $(FILTER_TB) $(FILTER_TB_H)
	@mkdir -p $(FILTER_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) -Mdir $(FILTER_BUILD)/obj -CFLAGS -I$(abspath dv/common) \
	  --top-module vgm_filter $(FILTER_RTL) $(FILTER_CHECKERS) $(abspath $(FILTER_TB)) \
	  > $(FILTER_BUILD)/build.log 2>&1 || (tail -40 $(FILTER_BUILD)/build.log; exit 1)

# Every case runs even after a failure, and the target fails if any did
test-filter: $(FILTER_BIN)
	@status=0; \
	if [ -z "$(FILTER_CASES)" ]; then echo "test-filter: no cases"; exit 1; fi; \
	for case in $(FILTER_CASES); do \
	  log=$(FILTER_BUILD)/$$(basename $$case .txt).log; \
	  $(FILTER_BIN) $$case $(SIM_RUN) > $$log 2>&1; rc=$$?; \
	  grep -E '^(case|PASS|FAIL|MISMATCH|throughput|footprints|%Error)' $$log | head -20; \
	  if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log; then \
	    echo "test-filter: $$case failed"; status=1; \
	  fi; \
	done; \
	exit $$status

lint-filter:
	$(VERILATOR) --lint-only -Wall --assert -Irtl rtl/vgm_lint.vlt --top-module vgm_filter \
	  $(FILTER_RTL) $(FILTER_CHECKERS)
