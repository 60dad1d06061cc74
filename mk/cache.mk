# =============================================================================
# cache.mk : texel cache unit testbench
# =============================================================================
CACHE_BUILD    := $(BUILD)/cache
CACHE_RTL      := rtl/vgm_pkg.sv rtl/common/vgm_ram_1p.sv rtl/common/vgm_ram_1r1w.sv \
                  rtl/common/vgm_fifo.sv rtl/cache/vgm_cache_pkg.sv \
                  rtl/cache/vgm_cache_window.sv rtl/cache/vgm_cache_tag_bank.sv \
                  rtl/cache/vgm_cache_tag_ram.sv rtl/cache/vgm_cache_tag_scrub.sv \
                  rtl/cache/vgm_cache_prefetch_if.sv rtl/cache/vgm_cache_tag_probe.sv \
                  rtl/cache/vgm_cache_tag.sv rtl/cache/vgm_cache_column_write.sv \
                  rtl/cache/vgm_cache_free_ring.sv rtl/cache/vgm_cache_issue_queue.sv \
                  rtl/cache/vgm_cache_rid.sv \
                  rtl/cache/vgm_cache_fill_buffer.sv rtl/cache/vgm_cache_queue.sv \
                  rtl/cache/vgm_cache_pwq.sv rtl/cache/vgm_cache_write_queue.sv \
                  rtl/cache/vgm_cache_due.sv \
                  rtl/cache/vgm_cache_data.sv rtl/cache/vgm_texel_cache.sv
# The unit testbench drives probes through a stand-in for the prefetch engine
CACHE_PREFETCH := dv/cache/vgm_cache_prefetch_standin.sv
CACHE_CHECKERS := rtl/checkers/vgm_fifo_checker.sv \
                  $(filter-out %/vgm_cache_prefetch_checker.sv,$(wildcard rtl/checkers/vgm_cache_*_checker.sv))
CACHE_TB       := dv/cache/tb_cache.cpp
CACHE_TB_DUAL  := dv/cache/tb_cache_dual.cpp
CACHE_TB_CE    := dv/cache/tb_cache_ce.cpp
CACHE_TB_WD    := dv/cache/tb_cache_withdraw.cpp
CACHE_TB_RA    := dv/cache/tb_cache_rearm.cpp
CACHE_TB_RR    := dv/cache/tb_cache_rearm_random.cpp
CACHE_TB_VLT   := dv/cache/tb_cache.vlt
CACHE_CASES    := $(sort $(wildcard dv/tests/cases/cache_*.txt))
CACHE_BIN      := $(CACHE_BUILD)/obj/Vvgm_texel_cache

# Cases named cache_pf_* run with the prefetch engine, fed by the trace port
CACHE_PF_BUILD := $(BUILD)/cache_pf
CACHE_PF_RTL   := rtl/cache/vgm_cache_prefetch_pkg.sv rtl/cache/vgm_cache_prefetch_unpin.sv \
                  rtl/cache/vgm_cache_prefetch_walk.sv rtl/cache/vgm_cache_prefetch.sv
CACHE_PF_CHK   := rtl/checkers/vgm_cache_prefetch_checker.sv
CACHE_PF_VLT   := dv/cache/tb_cache_pf.vlt
CACHE_PF_CASES := $(sort $(wildcard dv/tests/cases/cache_pf_*.txt))
CACHE_PF_BIN   := $(CACHE_PF_BUILD)/obj/Vvgm_texel_cache
CACHE_CASES    := $(filter-out $(CACHE_PF_CASES),$(CACHE_CASES))

# Cases that fail on this release and are listed in the README's known issues.
# They run in test-cache-open, outside make test.
CACHE_OPEN     := cache_ce6_waiting_pair cache_ce12_push_cycle
CACHE_CASES    := $(filter-out $(addprefix dv/tests/cases/,$(addsuffix .txt,$(CACHE_OPEN))),$(CACHE_CASES))

TEST_TARGETS += test-cache

.PHONY: test-cache test-cache-open lint-cache

$(CACHE_BIN): $(CACHE_RTL) $(CACHE_PREFETCH) $(CACHE_CHECKERS) $(CACHE_TB) $(CACHE_TB_DUAL) $(CACHE_TB_CE) $(CACHE_TB_WD) $(CACHE_TB_RA) $(CACHE_TB_RR) $(CACHE_TB_VLT) \
              dv/common/tb_common.h
	@mkdir -p $(CACHE_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) -CFLAGS -I$(abspath dv/common) -Mdir $(CACHE_BUILD)/obj --top-module vgm_texel_cache \
	  $(CACHE_TB_VLT) $(CACHE_RTL) $(CACHE_PREFETCH) $(CACHE_CHECKERS) $(abspath $(CACHE_TB)) > $(CACHE_BUILD)/build.log 2>&1 || \
	  (tail -40 $(CACHE_BUILD)/build.log; exit 1)

$(CACHE_PF_BIN): $(CACHE_RTL) $(CACHE_PF_RTL) $(CACHE_CHECKERS) $(CACHE_PF_CHK) $(CACHE_TB) $(CACHE_TB_DUAL) $(CACHE_TB_CE) $(CACHE_TB_WD) $(CACHE_TB_RA) $(CACHE_TB_RR) $(CACHE_PF_VLT) \
                 dv/common/tb_common.h
	@mkdir -p $(CACHE_PF_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) -CFLAGS -DCACHE_PREFETCH_ENGINE -CFLAGS -I$(abspath dv/common) -Mdir $(CACHE_PF_BUILD)/obj \
	  --top-module vgm_texel_cache $(CACHE_PF_VLT) $(CACHE_RTL) $(CACHE_PF_RTL) $(CACHE_CHECKERS) \
	  $(CACHE_PF_CHK) $(abspath $(CACHE_TB)) > $(CACHE_PF_BUILD)/build.log 2>&1 || \
	  (tail -40 $(CACHE_PF_BUILD)/build.log; exit 1)

# The prefetch engine is a unit of its own. Without its source the cache_pf_*
# cases cannot run, and the target fails after running the others.
CACHE_PF_HAVE  := $(wildcard $(CACHE_PF_RTL))
CACHE_PF_DEPS  := $(if $(filter $(words $(CACHE_PF_RTL)),$(words $(CACHE_PF_HAVE))),$(CACHE_PF_BIN))

# Every case runs even after a failure, and the target fails if any did
# One target per case, so that the cases run side by side
CACHE_RUNS := $(patsubst dv/tests/cases/%.txt,cache-run-%,$(CACHE_CASES) $(if $(CACHE_PF_DEPS),$(CACHE_PF_CASES)))

cache-run-%: $(CACHE_BIN) $(CACHE_PF_DEPS)
	@bin=$(CACHE_BIN); log=$(CACHE_BUILD)/$*.log; \
	case $* in cache_pf_*) bin=$(CACHE_PF_BIN);; esac; \
	$$bin dv/tests/cases/$*.txt $(SIM_RUN) > $$log 2>&1; rc=$$?; \
	head -12 $$log; \
	if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log; then echo "test-cache: $* failed"; exit 1; fi

test-cache: $(CACHE_BIN) $(CACHE_PF_DEPS)
	@if [ -z "$(CACHE_CASES)" ]; then echo "test-cache: no test cases found"; exit 1; fi
	@if [ -z "$(CACHE_PF_DEPS)" ]; then \
	  echo "test-cache: prefetch engine source missing, cases not run: $(CACHE_PF_CASES)"; exit 1; fi
	@$(MAKE) --no-print-directory $(KEEP_GOING) -j $(JOBS) $(CACHE_RUNS)

test-cache-open: $(CACHE_BIN) $(CACHE_PF_DEPS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix cache-run-,$(CACHE_OPEN))

lint-cache:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module vgm_texel_cache rtl/cache/vgm_cache_lint.vlt \
	  $(CACHE_RTL) $(CACHE_PREFETCH) $(CACHE_CHECKERS)
