# =============================================================================
# syn.mk : ASAP7 synthesis, timing and place-and-route, outside CI
# =============================================================================
SYN_BUILD   := $(BUILD)/syn
SYN_UNITS   ?= vgm_timing vgm_pose vgm_axi_rd vgm_mesh_fetch vgm_coord_gen \
               vgm_texel_cache vgm_filter vgm_line_buffer vgm_slice_enc \
               vgm_packer vgm_regs
SYN_TOP     ?= vgm_lsr_top
SYN_THREADS ?= 2

# The flow runs as its own make, away from this one's flags and jobs. A short
# TMPDIR keeps abc from hanging.
SYN_FLOW = env -u MAKEFLAGS -u MFLAGS TMPDIR=/tmp $(MAKE) --no-print-directory \
           -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
           WORK_HOME=$(abspath $(SYN_BUILD)) NUM_CORES=$(SYN_THREADS)

SYN_RESULTS = $(SYN_BUILD)/results/asap7/$(1)/base

.PHONY: synth syn-filelist syn-filelist-check syn-table syn-$(SYN_TOP)

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------
SYN_RAM_COMMON := rtl/common/vgm_ram_asap7_pkg.sv rtl/common/vgm_ram_hold_asap7.sv \
                  rtl/common/vgm_ram_macros_asap7.sv
SYN_RAM_SWAP   := sed -e 's|^rtl/common/vgm_ram_1p\.sv$$|$(subst .sv ,.sv\n,$(SYN_RAM_COMMON))\nrtl/common/vgm_ram_1p_asap7.sv|' \
                      -e 's|^rtl/common/vgm_ram_1r1w\.sv$$|rtl/common/vgm_ram_1r1w_asap7.sv|' $(RTL_F)

syn-filelist:
	$(SYN_RAM_SWAP) > syn/vgm_lsr_syn.f

syn-filelist-check:
	@$(SYN_RAM_SWAP) | diff -q - syn/vgm_lsr_syn.f > /dev/null \
	  || { echo "syn/vgm_lsr_syn.f differs from $(RTL_F), run make syn-filelist"; exit 1; }

# -----------------------------------------------------------------------------
# Synthesis and slow-corner timing, one design per run
# -----------------------------------------------------------------------------
# Each design leaves build/syn/sta/<design>.sum. It reads "started" while the
# run is going, so a run that was stopped is never mistaken for a result.
SYN_TIMEOUT ?= 4h
SYN_STA      = sta -no_init -no_splash -threads $(SYN_THREADS) -exit syn/scripts/sta_synth.tcl
SYN_LIBS_OF  = $$($(SYN_FLOW) DESIGN_NAME=$(1) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
SYN_SOURCES  = $(shell grep -v '^\s*$$' syn/vgm_lsr_syn.f)

syn-%: syn-filelist-check
	@mkdir -p $(SYN_BUILD)/sta
	@echo "SUMMARY $* started" > $(SYN_BUILD)/sta/$*.sum
	@$(SYN_FLOW) DESIGN_NAME=$* clean_synth > /dev/null
	timeout $(SYN_TIMEOUT) $(SYN_FLOW) DESIGN_NAME=$* synth > $(SYN_BUILD)/sta/$*.flow.log 2>&1; \
	  status=$$?; [ $$status -eq 0 ] && exit 0; tail -n 30 $(SYN_BUILD)/sta/$*.flow.log; \
	  result=synthesis_failed; [ $$status -eq 124 ] && result=synthesis_timeout; \
	  echo "SUMMARY $* $$result" > $(SYN_BUILD)/sta/$*.sum; exit 1
	SYN_LIBS="$(call SYN_LIBS_OF,$*)" SYN_NETLIST=$(call SYN_RESULTS,$*)/1_2_yosys.v \
	  SYN_DESIGN=$* SYN_SDC=syn/constraint.sdc $(SYN_STA) > $(SYN_BUILD)/sta/$*.rpt 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/sta/$*.rpt; \
	       echo "SUMMARY $* timing_failed" > $(SYN_BUILD)/sta/$*.sum; exit 1; }
	@grep '^SUMMARY' $(SYN_BUILD)/sta/$*.rpt > $(SYN_BUILD)/sta/$*.sum \
	  || { echo "SUMMARY $* no_summary" > $(SYN_BUILD)/sta/$*.sum; exit 1; }
	@cat $(SYN_BUILD)/sta/$*.sum

# The top is timed from the units' own netlists. Only the glue (the eye
# wrappers and the reset synchronizer) is synthesized here, with every unit
# a black box, and OpenSTA links the glue to the unit netlists. Every unit
# must have finished on the current RTL first. Yosys writes the unit
# parameters on each black-box instance, which the OpenSTA netlist reader
# rejects, so the glue is timed from a copy without them.
SYN_TOP_GLUE     = $(SYN_BUILD)/sta/$(SYN_TOP).glue.v
SYN_TOP_NETLISTS = $(foreach unit,$(SYN_UNITS),$(call SYN_RESULTS,$(unit))/1_2_yosys.v) \
                   $(SYN_TOP_GLUE)

syn-$(SYN_TOP): syn-filelist-check
	@mkdir -p $(SYN_BUILD)/sta
	@echo "SUMMARY $(SYN_TOP) started" > $(SYN_BUILD)/sta/$(SYN_TOP).sum
	@missing=""; for unit in $(SYN_UNITS); do \
	  netlist=$(SYN_BUILD)/results/asap7/$$unit/base/1_2_yosys.v; \
	  if ! grep -q ' slack=' $(SYN_BUILD)/sta/$$unit.sum 2> /dev/null || [ ! -f $$netlist ] \
	     || [ -n "$$(find $(SYN_SOURCES) -newer $$netlist | head -n 1)" ]; then \
	    missing="$$missing,$$unit"; \
	  fi; \
	done; \
	if [ -n "$$missing" ]; then \
	  echo "SUMMARY $(SYN_TOP) units_missing=$${missing#,}" | tee $(SYN_BUILD)/sta/$(SYN_TOP).sum; \
	  exit 1; \
	fi
	@$(SYN_FLOW) DESIGN_NAME=$(SYN_TOP) clean_synth > /dev/null
	$(SYN_FLOW) DESIGN_NAME=$(SYN_TOP) SYNTH_BLACKBOXES="$(SYN_UNITS)" \
	  $(abspath $(call SYN_RESULTS,$(SYN_TOP)))/1_2_yosys.v > $(SYN_BUILD)/sta/$(SYN_TOP).flow.log 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/sta/$(SYN_TOP).flow.log; \
	       echo "SUMMARY $(SYN_TOP) synthesis_failed" > $(SYN_BUILD)/sta/$(SYN_TOP).sum; exit 1; }
	perl -0pe 's/ #\(\n(\s*\.\w+\([^()\n]*\),?\n)*\s*\)//g' \
	  $(call SYN_RESULTS,$(SYN_TOP))/1_2_yosys.v > $(SYN_TOP_GLUE)
	SYN_LIBS="$(call SYN_LIBS_OF,$(SYN_TOP))" SYN_NETLIST="$(SYN_TOP_NETLISTS)" \
	  SYN_DESIGN=$(SYN_TOP) SYN_THROUGH_UNITS="$(SYN_UNITS)" SYN_SDC=syn/constraint.sdc \
	  $(SYN_STA) > $(SYN_BUILD)/sta/$(SYN_TOP).rpt 2>&1 \
	  || { tail -n 30 $(SYN_BUILD)/sta/$(SYN_TOP).rpt; \
	       echo "SUMMARY $(SYN_TOP) timing_failed" > $(SYN_BUILD)/sta/$(SYN_TOP).sum; exit 1; }
	@grep '^SUMMARY' $(SYN_BUILD)/sta/$(SYN_TOP).rpt > $(SYN_BUILD)/sta/$(SYN_TOP).sum \
	  || { echo "SUMMARY $(SYN_TOP) no_summary" > $(SYN_BUILD)/sta/$(SYN_TOP).sum; exit 1; }
	@grep '^THROUGH' $(SYN_BUILD)/sta/$(SYN_TOP).rpt > $(SYN_BUILD)/sta/$(SYN_TOP).through || true
	@cat $(SYN_BUILD)/sta/$(SYN_TOP).sum

# Every unit, then the top. Units run in parallel under make -j. A design
# that fails to build or to meet setup makes the target fail after the table
# is written.
synth: syn-filelist-check
	@rm -f $(SYN_BUILD)/sta/*.sum
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix syn-,$(SYN_UNITS)) || status=1; \
	$(MAKE) --no-print-directory syn-$(SYN_TOP) || status=1; \
	$(MAKE) --no-print-directory syn-table || status=1; exit $$status

syn-table:
	@mkdir -p $(SYN_BUILD)
	python3 syn/scripts/syn_table.py --sta $(SYN_BUILD)/sta --top $(SYN_TOP) \
	  $(SYN_UNITS) $(SYN_TOP) \
	  > $(SYN_BUILD)/summary.txt; status=$$?; cat $(SYN_BUILD)/summary.txt; exit $$status

# -----------------------------------------------------------------------------
# Paths through units
# -----------------------------------------------------------------------------
# Lists, from the RTL, every unit output that an input reaches in the same
# cycle. These paths continue in the neighbouring units, so only the top-level
# run times them.
.PHONY: syn-through
syn-through: syn-filelist-check
	@mkdir -p $(SYN_BUILD)
	@set -o pipefail; for unit in $(SYN_UNITS); do \
	  SYN_DESIGN=$$unit SYN_LIBS="$(call SYN_LIBS_OF,$$unit)" TMPDIR=/tmp \
	    yosys -q -c syn/scripts/through.tcl || exit 1; \
	done | tee $(SYN_BUILD)/through.txt

# -----------------------------------------------------------------------------
# Place and route, unit by unit
# -----------------------------------------------------------------------------
# Each unit has its own flow folder under build/pnr and goes from synthesis
# through detailed routing and the final report, which times the extracted
# routes at both corners. The layout is not written out as GDS. The coordinate
# generator is too large to route whole, so its two largest submodules that
# fit are laid out as designs of their own.
PNR_BUILD  := $(BUILD)/pnr
PNR_UNITS  ?= vgm_axi_rd vgm_mesh_fetch vgm_line_buffer vgm_packer vgm_timing \
              vgm_regs vgm_slice_enc vgm_texel_cache vgm_coord_divide \
              vgm_coord_setup
PNR_FLOW    = env -u MAKEFLAGS -u MFLAGS TMPDIR=/tmp $(MAKE) --no-print-directory \
              -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              WORK_HOME=$(abspath $(PNR_BUILD))/$(1) NUM_CORES=$(SYN_THREADS) DESIGN_NAME=$(1) \
              VGM_CACHE_PKG=$(abspath $(PNR_CACHE_PKG))
PNR_REPORT  = $(abspath $(PNR_BUILD))/$(1)/logs/asap7/$(1)/base/6_report.log

.PHONY: pnr pnr-report

# The texel cache is laid out with 2^PNR_CACHE_SET_W sets per bank instead of
# 256, from a copy of its package. Below 64 sets the tag copies fall under the
# RAM wrapper's macro threshold and turn into flops.
PNR_CACHE_SET_W ?= 6
PNR_CACHE_SETS   = $(shell echo $$((1 << $(PNR_CACHE_SET_W))))
PNR_CACHE_PKG    = $(PNR_BUILD)/vgm_texel_cache/vgm_cache_pkg_$(PNR_CACHE_SETS).sv

$(PNR_CACHE_PKG): rtl/cache/vgm_cache_pkg.sv
	@mkdir -p $(@D)
	sed -e 's/^\(  localparam int unsigned SET_NUM *= *\)256;/\1$(PNR_CACHE_SETS);/' \
	    -e 's/^\(  localparam int unsigned SET_W *= *\)8;/\1$(PNR_CACHE_SET_W);/' $< > $@.tmp
	@[ $$(diff $< $@.tmp | grep -c '^>') -eq 2 ] \
	  || { echo "$<: SET_NUM and SET_W not found"; rm -f $@.tmp; exit 1; }
	@mv $@.tmp $@

pnr-vgm_texel_cache: $(PNR_CACHE_PKG)

pnr-%: syn-filelist-check
	@mkdir -p $(PNR_BUILD)/$*
	$(call PNR_FLOW,$*) $(call PNR_REPORT,$*) > $(PNR_BUILD)/$*/flow.log 2>&1 \
	  || { tail -n 20 $(PNR_BUILD)/$*/flow.log; exit 1; }

# Every unit is run, also after a failure, and the report covers them all
pnr: syn-filelist-check
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; exit $$status

pnr-report:
	@mkdir -p $(PNR_BUILD)
	python3 syn/scripts/pnr_report.py --build $(PNR_BUILD) $(PNR_UNITS) \
	  > $(PNR_BUILD)/summary.txt; status=$$?; cat $(PNR_BUILD)/summary.txt; exit $$status

# -----------------------------------------------------------------------------
# RAM wrapper check
# -----------------------------------------------------------------------------
# The synthesis wrappers run random traffic against the behavioral ones, with
# macro models built from two templates. Shapes are DEPTHxWIDTH, those of the
# design plus a few that select other macros or flops.
RAMCHECK_DIR    := $(SYN_BUILD)/ramcheck
RAMCHECK_1P     := 128x670 256x512 270x60 540x32 2048x39 64x256 16x8 1024x161 128x952
RAMCHECK_1R1W   := 64x256 192x256 256x64 256x107 8x288
SYN_MACROS      := $(sort $(shell grep -o 'fake[a-z0-9]*_[0-9]*x[0-9]*' syn/config.mk))

# Macro models into folder $(1), one per macro of syn/config.mk
define syn-macro-models
	@mkdir -p $(1)
	@for name in $(SYN_MACROS); do \
	  shape=$${name##*_}; template=syn/tb/macro_1p.sv.in; \
	  case $$name in fakeregfile*) template=syn/tb/macro_1r1w.sv.in;; esac; \
	  sed -e "s/@NAME@/$$name/g" -e "s/@DEPTH@/$${shape%x*}/g" -e "s/@WIDTH@/$${shape#*x}/g" \
	    $$template > $(1)/$$name.sv; \
	done
endef

.PHONY: syn-ramcheck
syn-ramcheck:
	$(call syn-macro-models,$(RAMCHECK_DIR)/models)
	@sed 's/module vgm_ram_1p/module ref_ram_1p/' rtl/common/vgm_ram_1p.sv > $(RAMCHECK_DIR)/ref_ram_1p.sv
	@sed 's/module vgm_ram_1r1w/module ref_ram_1r1w/' rtl/common/vgm_ram_1r1w.sv > $(RAMCHECK_DIR)/ref_ram_1r1w.sv
	@status=0; \
	for case in $(addprefix 0:,$(RAMCHECK_1P)) $(addprefix 1:,$(RAMCHECK_1R1W)); do \
	  two=$${case%%:*}; shape=$${case#*:}; dir=$(RAMCHECK_DIR)/$$two-$$shape; \
	  $(VERILATOR) --binary -j 1 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
	    -Wno-style --top-module vgm_ram_asap7_tb -Mdir $$dir \
	    -GDEPTH=$${shape%x*} -GWIDTH=$${shape#*x} -GTWO_PORT=$$two \
	    $(RAMCHECK_DIR)/ref_ram_1p.sv $(RAMCHECK_DIR)/ref_ram_1r1w.sv \
	    $(SYN_RAM_COMMON) rtl/common/vgm_ram_1p_asap7.sv rtl/common/vgm_ram_1r1w_asap7.sv \
	    $(RAMCHECK_DIR)/models/*.sv syn/tb/vgm_ram_asap7_tb.sv > $$dir.log 2>&1 \
	    || { echo "FAIL $$case does not build, see $$dir.log"; status=1; continue; }; \
	  result=$$($$dir/Vvgm_ram_asap7_tb +verilator+rand+reset+2 | grep -E '^(PASS|FAIL)'); \
	  echo "$${result:-FAIL $$case has no result line}" | tee -a $$dir.log; \
	  case "$$result" in PASS*) ;; *) status=1;; esac; \
	done; exit $$status
