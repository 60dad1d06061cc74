# =============================================================================
# syn.mk : ASAP7 synthesis, timing and place-and-route, outside CI
# =============================================================================
SYN_BUILD   := $(BUILD)/syn
SYN_UNITS   ?= vgm_timing vgm_pose vgm_axi_rd vgm_mesh_fetch vgm_coord_gen \
               vgm_texel_cache vgm_filter vgm_line_buffer vgm_slice_enc \
               vgm_packer vgm_regs
SYN_TOP     ?= vgm_lsr_top
SYN_THREADS ?= 2
PNR_DESIGN  ?= vgm_regs

# The flow runs as its own make, away from this one's flags and jobs. A short
# TMPDIR keeps abc from hanging.
SYN_FLOW = env -u MAKEFLAGS -u MFLAGS TMPDIR=/tmp $(MAKE) --no-print-directory \
           -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
           WORK_HOME=$(abspath $(SYN_BUILD)) NUM_CORES=$(SYN_THREADS)

SYN_RESULTS = $(SYN_BUILD)/results/asap7/$(1)/base

.PHONY: synth pnr syn-filelist syn-filelist-check syn-table

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------
syn-filelist:
	sed -e 's#^rtl/common/vgm_ram_1p\.sv$$#rtl/common/vgm_ram_asap7_pkg.sv\nrtl/common/vgm_ram_1p_asap7.sv#' \
	    -e 's#^rtl/common/vgm_ram_1r1w\.sv$$#rtl/common/vgm_ram_1r1w_asap7.sv#' \
	    $(RTL_F) > syn/vgm_lsr_syn.f

syn-filelist-check:
	@sed -e 's#^rtl/common/vgm_ram_1p\.sv$$#rtl/common/vgm_ram_asap7_pkg.sv\nrtl/common/vgm_ram_1p_asap7.sv#' \
	     -e 's#^rtl/common/vgm_ram_1r1w\.sv$$#rtl/common/vgm_ram_1r1w_asap7.sv#' \
	     $(RTL_F) | diff -q - syn/vgm_lsr_syn.f > /dev/null \
	  || { echo "syn/vgm_lsr_syn.f differs from $(RTL_F), run make syn-filelist"; exit 1; }

# -----------------------------------------------------------------------------
# Synthesis and slow-corner timing, one design per run
# -----------------------------------------------------------------------------
syn-%: syn-filelist-check
	@mkdir -p $(SYN_BUILD)/sta
	@rm -f $(SYN_BUILD)/sta/$*.sum
	@$(SYN_FLOW) DESIGN_NAME=$* clean_synth > /dev/null
	$(SYN_FLOW) DESIGN_NAME=$* synth > $(SYN_BUILD)/sta/$*.flow.log 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/sta/$*.flow.log; \
	       echo "SUMMARY $* synthesis_failed" > $(SYN_BUILD)/sta/$*.sum; exit 1; }
	SYN_LIBS="$$($(SYN_FLOW) DESIGN_NAME=$* print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	SYN_NETLIST=$(call SYN_RESULTS,$*)/1_2_yosys.v SYN_DESIGN=$* SYN_SDC=syn/constraint.sdc \
	  sta -no_init -no_splash -threads $(SYN_THREADS) -exit syn/scripts/sta_synth.tcl \
	  > $(SYN_BUILD)/sta/$*.rpt 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/sta/$*.rpt; \
	       echo "SUMMARY $* timing_failed" > $(SYN_BUILD)/sta/$*.sum; exit 1; }
	@grep '^SUMMARY' $(SYN_BUILD)/sta/$*.rpt > $(SYN_BUILD)/sta/$*.sum \
	  || { echo "SUMMARY $* no_summary" > $(SYN_BUILD)/sta/$*.sum; exit 1; }
	@cat $(SYN_BUILD)/sta/$*.sum

# Every unit, then the whole top. A design that fails to build or to meet
# setup makes the target fail after the table is written.
synth: syn-filelist-check
	@rm -f $(SYN_BUILD)/sta/*.sum
	@status=0; for design in $(SYN_UNITS) $(SYN_TOP); do \
	  $(MAKE) --no-print-directory syn-$$design || status=1; \
	done; \
	$(MAKE) --no-print-directory syn-table || status=1; exit $$status

syn-table:
	@for design in $(SYN_UNITS) $(SYN_TOP); do \
	  cat $(SYN_BUILD)/sta/$$design.sum 2>/dev/null || echo "SUMMARY $$design no_result"; \
	done | tee $(SYN_BUILD)/summary.txt
	@! grep -v 'slack=[0-9]' $(SYN_BUILD)/summary.txt > /dev/null \
	  || { echo "synth: designs failing or missing, see $(SYN_BUILD)/summary.txt"; exit 1; }

# -----------------------------------------------------------------------------
# Place and route of one small unit
# -----------------------------------------------------------------------------
pnr: syn-filelist-check
	@mkdir -p $(SYN_BUILD)
	set -o pipefail; $(SYN_FLOW) DESIGN_NAME=$(PNR_DESIGN) route 2>&1 \
	  | tee $(SYN_BUILD)/$(PNR_DESIGN).pnr.log

# -----------------------------------------------------------------------------
# RAM wrapper check
# -----------------------------------------------------------------------------
# The synthesis wrappers run random traffic against the behavioral ones, with
# macro models built from two templates. Shapes are DEPTHxWIDTH, those of the
# design plus a few that select other macros or flops.
RAMCHECK_DIR    := $(SYN_BUILD)/ramcheck
RAMCHECK_1P     := 128x670 256x512 270x60 540x32 2048x39 64x256 16x8
RAMCHECK_1R1W   := 64x256 192x256 256x64 256x107 8x288
RAMCHECK_MACROS := $(sort $(shell grep -o 'fake[a-z0-9]*_[0-9]*x[0-9]*' syn/config.mk))

.PHONY: syn-ramcheck
syn-ramcheck:
	@mkdir -p $(RAMCHECK_DIR)/models
	@for name in $(RAMCHECK_MACROS); do \
	  shape=$${name##*_}; template=syn/tb/macro_1p.sv.in; \
	  case $$name in fakeregfile*) template=syn/tb/macro_1r1w.sv.in;; esac; \
	  sed -e "s/@NAME@/$$name/g" -e "s/@DEPTH@/$${shape%x*}/g" -e "s/@WIDTH@/$${shape#*x}/g" \
	    $$template > $(RAMCHECK_DIR)/models/$$name.sv; \
	done
	@sed 's/module vgm_ram_1p/module ref_ram_1p/' rtl/common/vgm_ram_1p.sv > $(RAMCHECK_DIR)/ref_ram_1p.sv
	@sed 's/module vgm_ram_1r1w/module ref_ram_1r1w/' rtl/common/vgm_ram_1r1w.sv > $(RAMCHECK_DIR)/ref_ram_1r1w.sv
	@status=0; \
	for case in $(addprefix 0:,$(RAMCHECK_1P)) $(addprefix 1:,$(RAMCHECK_1R1W)); do \
	  two=$${case%%:*}; shape=$${case#*:}; dir=$(RAMCHECK_DIR)/$$two-$$shape; \
	  $(VERILATOR) --binary -j 1 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
	    -Wno-style --top-module vgm_ram_asap7_tb -Mdir $$dir \
	    -GDEPTH=$${shape%x*} -GWIDTH=$${shape#*x} -GTWO_PORT=$$two \
	    $(RAMCHECK_DIR)/ref_ram_1p.sv $(RAMCHECK_DIR)/ref_ram_1r1w.sv \
	    rtl/common/vgm_ram_1p_asap7.sv rtl/common/vgm_ram_1r1w_asap7.sv \
	    $(RAMCHECK_DIR)/models/*.sv syn/tb/vgm_ram_asap7_tb.sv > $$dir.log 2>&1 \
	    || { echo "FAIL $$case does not build, see $$dir.log"; status=1; continue; }; \
	  result=$$($$dir/Vvgm_ram_asap7_tb +verilator+rand+reset+2 | grep -E '^(PASS|FAIL)'); \
	  echo "$${result:-FAIL $$case has no result line}" | tee -a $$dir.log; \
	  case "$$result" in PASS*) ;; *) status=1;; esac; \
	done; exit $$status
