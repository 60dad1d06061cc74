# =============================================================================
# coverage.mk : line, branch and cover-point coverage of the RTL
# =============================================================================
COVERAGE_BUILD   := $(BUILD)/coverage
COVERAGE_DIR     := dv/coverage
COVERAGE_SOURCES := $(COVERAGE_DIR)/vgm_coverage_dump.sv $(abspath $(COVERAGE_DIR)/vgm_coverage_dump.cpp)
COVERAGE_POINTS  := rtl/checkers/vgm_cover_points.sv
COVERAGE_JOBS    ?= $(JOBS)
COVERAGE_MERGED  := $(COVERAGE_BUILD)/coverage.dat
COVERAGE_INFO    := $(COVERAGE_BUILD)/coverage.info
COVERAGE_DATA     = $(foreach name,$(COVERAGE_NAMES),$(COVERAGE_BUILD)/data/$(name)/*.dat)

# Test target and simulated top of every contributing run
COVERAGE_RUNS := top:vgm_lsr_top               \
                 cache:vgm_texel_cache         \
                 enc:vgm_slice_enc             \
                 coord-gen:vgm_coord_gen       \
                 coord-mesh:vgm_coord_mesh_harness \
                 mesh-fetch:vgm_mesh_fetch     \
                 filter:vgm_filter             \
                 timing:vgm_timing             \
                 pose:vgm_pose                 \
                 axi-rd:vgm_axi_rd             \
                 regs:vgm_regs                 \
                 packer:vgm_packer             \
                 line-buffer:vgm_line_buffer
COVERAGE_NAMES := $(foreach run,$(COVERAGE_RUNS),$(firstword $(subst :, ,$(run))))
coverage_top    = $(word 2,$(subst :, ,$(filter $(1):%,$(COVERAGE_RUNS))))

# The top build reads every checker already, so only the unit builds are
# given the cover points.
coverage_flags  = +define+VGM_COVERAGE_TOP=$(call coverage_top,$(1)) \
                  $(if $(filter top,$(1)),,$(COVERAGE_POINTS))

# Verilator joins its output into one C++ file per build job, and the top
# registers its 56,000 coverage points in a function of 40,000 calls. The
# compiler had not finished that part of the top build after 43 minutes, so
# long functions are split and every file is compiled alone.
COVERAGE_SPLIT      := --output-split-cfuncs 1000 --output-groups 0
COVERAGE_VSIM_FLAGS := $(VSIM_FLAGS) --coverage-line --coverage-user $(COVERAGE_SPLIT) $(COVERAGE_SOURCES)

.PHONY: coverage coverage-runs coverage-report

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# The unit builds take no notice of flags or of the bound files, so a change
# to either clears the coverage builds.
$(COVERAGE_BUILD)/sources.stamp: mk/coverage.mk $(COVERAGE_DIR)/vgm_coverage_dump.sv \
                                 $(COVERAGE_DIR)/vgm_coverage_dump.cpp $(COVERAGE_POINTS)
	rm -rf $(addprefix $(COVERAGE_BUILD)/,$(COVERAGE_NAMES))
	@mkdir -p $(COVERAGE_BUILD)
	@touch $@

coverage-run-%: $(COVERAGE_BUILD)/sources.stamp
	@rm -rf $(COVERAGE_BUILD)/data/$*
	@mkdir -p $(COVERAGE_BUILD)/data/$* $(COVERAGE_BUILD)/logs
	@start=$$SECONDS; \
	$(MAKE) --no-print-directory test-$* BUILD=$(COVERAGE_BUILD)/$* JOBS=$(COVERAGE_JOBS) \
	  'VSIM_FLAGS=$(COVERAGE_VSIM_FLAGS) $(call coverage_flags,$*)' \
	  'SIM_RUN=$(SIM_RUN) +verilator+coverage+file+$(COVERAGE_BUILD)/data/$*/coverage.dat' \
	  > $(COVERAGE_BUILD)/logs/$*.log 2>&1; status=$$?; \
	if [ $$status -ne 0 ]; then \
	  tail -n 30 $(COVERAGE_BUILD)/logs/$*.log; echo "coverage: test-$* failed"; exit 1; fi; \
	echo "coverage: test-$* done, $$(ls $(COVERAGE_BUILD)/data/$* | wc -l) data files, $$((SECONDS - start)) s"

coverage-runs: $(addprefix coverage-run-,$(COVERAGE_NAMES))

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
coverage:
	@$(MAKE) --no-print-directory -k -j $(COVERAGE_JOBS) coverage-runs
	@$(MAKE) --no-print-directory coverage-report

# The merge is rewritten from the data of every run, never added to the
# output of an earlier report. verilator_coverage skips a data record that it
# cannot read and still succeeds, so every record is checked first.
coverage-report:
	@for name in $(COVERAGE_NAMES); do \
	  ls $(COVERAGE_BUILD)/data/$$name/*.dat > /dev/null 2>&1 || { echo "coverage: no data from test-$$name"; exit 1; }; \
	done

	@if grep -aLx "# SystemC::Coverage-3" $(COVERAGE_DATA) | grep . || \
	    grep -avxE "# SystemC::Coverage-3|C '.*' [0-9]+" $(COVERAGE_DATA) | cut -c1-160 | grep .; then \
	  echo "coverage: unreadable coverage data above"; exit 1; \
	fi

	@rm -rf $(COVERAGE_MERGED) $(COVERAGE_INFO) $(COVERAGE_BUILD)/annotated $(COVERAGE_BUILD)/summary.txt
	@mkdir -p $(COVERAGE_BUILD)/logs
	verilator_coverage --write $(COVERAGE_MERGED) $(COVERAGE_DATA)
	verilator_coverage --write-info $(COVERAGE_INFO) $(COVERAGE_MERGED)
	verilator_coverage --annotate $(COVERAGE_BUILD)/annotated --annotate-min 1 $(COVERAGE_MERGED) \
	  > $(COVERAGE_BUILD)/logs/annotate.log
	python3 $(COVERAGE_DIR)/vgm_coverage_report.py $(COVERAGE_BUILD) $(COVERAGE_DIR)/vgm_coverage_exclusions.txt
