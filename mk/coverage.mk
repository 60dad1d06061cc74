# =============================================================================
# coverage.mk : line, branch and cover-point coverage of the RTL
# =============================================================================
COVERAGE_BUILD   := $(BUILD)/coverage
COVERAGE_TESTS   := $(TEST_BUILD)/coverage-data
COVERAGE_STAMP   := $(TEST_BUILD)/tests.done
COVERAGE_MERGED  := $(COVERAGE_BUILD)/coverage.dat
COVERAGE_INFO    := $(COVERAGE_BUILD)/coverage.info

# Test targets of the C++ models alone, which build no RTL
COVERAGE_NO_RTL  := test-codec test-model
COVERAGE_NAMES    = $(filter-out $(COVERAGE_NO_RTL),$(TEST_TARGETS))
COVERAGE_FILES    = $(foreach name,$(COVERAGE_NAMES),$(COVERAGE_TESTS)/$(name)/*.dat)

.PHONY: coverage coverage-report

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# The data come from the last make test. It runs again first when it did not
# pass or when a source changed after it started.
coverage:
	@if [ ! -f $(COVERAGE_STAMP) ] || \
	    [ -n "$$(find Makefile mk rtl dv sw -newer $(COVERAGE_STAMP) -print -quit)" ]; then \
	  $(MAKE) --no-print-directory test || { echo "coverage: make test failed"; exit 1; }; \
	fi
	@$(MAKE) --no-print-directory coverage-report

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
# The merge is rewritten from the data of every run, never added to the
# output of an earlier report. verilator_coverage skips a data record that it
# cannot read and still succeeds, so every record is checked first.
coverage-report:
	@for name in $(COVERAGE_NAMES); do \
	  ls $(COVERAGE_TESTS)/$$name/*.dat > /dev/null 2>&1 || { echo "coverage: no data from $$name"; exit 1; }; \
	done

	@if grep -aLx "# SystemC::Coverage-3" $(COVERAGE_FILES) | grep . || \
	    grep -avxE "# SystemC::Coverage-3|C '.*' [0-9]+" $(COVERAGE_FILES) | cut -c1-160 | grep .; then \
	  echo "coverage: unreadable coverage data above"; exit 1; \
	fi

	@rm -rf $(COVERAGE_MERGED) $(COVERAGE_INFO) $(COVERAGE_BUILD)/annotated $(COVERAGE_BUILD)/summary.txt
	@mkdir -p $(COVERAGE_BUILD)/logs
	verilator_coverage --write $(COVERAGE_MERGED) $(COVERAGE_FILES)
	verilator_coverage --write-info $(COVERAGE_INFO) $(COVERAGE_MERGED)
	verilator_coverage --annotate $(COVERAGE_BUILD)/annotated --annotate-min 1 $(COVERAGE_MERGED) \
	  > $(COVERAGE_BUILD)/logs/annotate.log
	python3 $(COVERAGE_DIR)/vgm_coverage_report.py $(COVERAGE_BUILD) $(COVERAGE_DIR)/vgm_coverage_exclusions.txt
