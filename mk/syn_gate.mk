# =============================================================================
# syn_gate.mk : gate-level simulation of the ASAP7 netlists, outside CI
# =============================================================================
# The rules name variables of syn.mk, so this file must be read after it. The
# top is simulated from the copy of its glue that make syn-vgm_lsr_top writes
# without the unit parameters, which the unit netlists do not declare.
GATE_BUILD   := $(BUILD)/gate
GATE_SYN     ?= $(SYN_BUILD)
GATE_RESULTS  = $(GATE_SYN)/results/asap7
GATE_GLUE     = $(GATE_SYN)/sta/$(SYN_TOP).glue.v
GATE_DESIGN  ?= $(SYN_TOP)
GATE_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS  := $(GATE_BUILD)/models

GATE_RTL_UNITS   ?=
GATE_NET_UNITS    = $(filter-out $(GATE_RTL_UNITS),$(SYN_UNITS))

GATE_NETLIST      = $(GATE_RESULTS)/$(1)/base/1_2_yosys.v
GATE_RTL_VERILOG  = $(GATE_BUILD)/rtl/$(1).v
GATE_TOP_NETLISTS = $(foreach unit,$(GATE_NET_UNITS),$(call GATE_NETLIST,$(unit))) \
                    $(foreach unit,$(GATE_RTL_UNITS),$(call GATE_RTL_VERILOG,$(unit))) $(GATE_GLUE)
GATE_NETLISTS_OF  = $(if $(filter $(SYN_TOP),$(1)),$(GATE_TOP_NETLISTS),$(call GATE_NETLIST,$(1)))
GATE_PORTS_OF     = $(if $(filter $(SYN_TOP),$(1)),$(GATE_GLUE),$(call GATE_NETLIST,$(1)))

.PHONY: gate-models gate-xreset gate-xreset-selftest gate-axi-rd gate-e2e

# -----------------------------------------------------------------------------
# Models
# -----------------------------------------------------------------------------
$(GATE_MODELS)/.done: syn/tb/macro_1p.sv.in syn/tb/macro_1r1w.sv.in syn/config.mk
	$(call syn-macro-models,$(GATE_MODELS))
	@touch $@

gate-models: $(GATE_MODELS)/.done

# Icarus does not read the RTL, so a unit of GATE_RTL_UNITS enters the top's
# reset check as Verilog that Yosys elaborates from the synthesis sources. Its
# multiplexers are written as selects and gates rather than case statements,
# so that an unknown select gives an unknown result as in a netlist. Its flops
# are mapped to the library's flops, because Icarus took more than seven
# minutes to merge the events of one always block per flop. The macros stay
# instances of the models.
GATE_BLACKBOXES = $(addprefix --blackboxed-module ,$(SYN_MACROS))
GATE_SEQ_LIB    = $$(echo $(GATE_LIBERTY) | tr ' ' '\n' | grep _SEQ_)

$(GATE_BUILD)/rtl/%.v: $(SYN_SOURCES) $(GATE_MODELS)/.done
	@mkdir -p $(dir $@)
	TMPDIR=/tmp yosys -q -l $(@:.v=.log) -p "read_slang -D SYNTHESIS --compat=vcs --ignore-assertions \
	  --no-implicit-memories $(GATE_BLACKBOXES) --top $* $(SYN_SOURCES) $(GATE_MODELS)/*.sv; \
	  hierarchy -top $*; proc; pmuxtree; bmuxmap; demuxmap; bwmuxmap; \
	  opt_dff -nodffe -nosdff; simplemap t:\$$dff t:\$$dffe t:\$$adff t:\$$adffe t:\$$aldff t:\$$aldffe; \
	  dfflegalize -cell \$$_DFF_P_ 01 -cell \$$_DFF_PN0_ 01 -cell \$$_DFF_PN1_ 01; \
	  dfflibmap -liberty $(GATE_SEQ_LIB); opt_clean -purge; write_verilog -noattr $@"
	@! grep -q 'always @' $@ || { echo "$@: flops left unmapped"; exit 1; }

# Verilator does not run the UDP tables of the cell library's flops, so it
# simulates cells that Yosys builds from the same Liberty files that timing
# reads. Its inlining step grows with the square of a module's cell count, so
# each unit netlist is also flattened into those cells before Verilator reads
# it. The macros stay instances.
GATE_LIBERTY = $$(echo $(call SYN_LIBS_OF,$(SYN_TOP)) | tr ' ' '\n' | grep -v '/fake' | tr '\n' ' ')
GATE_FLAT    = $(GATE_BUILD)/flat/$(1).v

$(GATE_BUILD)/asap7_cells.v: syn/config.mk
	@mkdir -p $(GATE_BUILD)
	TMPDIR=/tmp yosys -q -p "read_liberty -ignore_miss_func $(GATE_LIBERTY); write_verilog -noattr $@"

$(GATE_BUILD)/flat/%.v: $(GATE_RESULTS)/%/base/1_2_yosys.v $(GATE_MODELS)/.done
	@mkdir -p $(dir $@)
	TMPDIR=/tmp yosys -q -l $(@:.v=.log) -p "read_liberty -ignore_miss_func $(GATE_LIBERTY); \
	  read_verilog -sv -lib $(GATE_MODELS)/*.sv; read_verilog $<; hierarchy -top $*; \
	  flatten; opt_clean -purge; write_verilog -noattr $@"

# -----------------------------------------------------------------------------
# Reset from unknown state, Icarus
# -----------------------------------------------------------------------------
# Every flop and RAM word starts unknown. The top is held in reset for 16
# cycles and run for 200 more, and every control output must be known from the
# fifth cycle of reset on. The levels are those of interface specification,
# section 2.3. Inputs are idle, ready inputs high. A unit gets every valid,
# ready and 1-bit output, and no level check. At the top, GATE_RTL_UNITS takes
# the listed units from the RTL, as Yosys elaborates it (above).
GATE_TOP_CONTROL := s_axil_awready s_axil_wready s_axil_bvalid s_axil_arready s_axil_rvalid irq \
                    m_axi_arvalid m_axi_rready pose_ready \
                    m_axis_eye0_tvalid m_axis_eye0_tlast m_axis_eye0_tuser \
                    m_axis_eye1_tvalid m_axis_eye1_tlast m_axis_eye1_tuser
GATE_TOP_LOW     := s_axil_awready s_axil_wready s_axil_bvalid s_axil_arready s_axil_rvalid irq \
                    m_axi_arvalid m_axi_rready pose_ready m_axis_eye0_tvalid m_axis_eye1_tvalid
GATE_TOP_HIGH    := m_axi_rready
GATE_TOP_INPUTS  := s_axil_bready s_axil_rready m_axis_eye0_tready m_axis_eye1_tready

GATE_XRESET_DIR   = $(GATE_BUILD)/xreset/$(GATE_DESIGN)$(if $(and $(filter $(SYN_TOP),$(GATE_DESIGN)), \
                      $(strip $(GATE_RTL_UNITS))),-rtl-$(subst $(space),-,$(strip \
                      $(patsubst vgm_%,%,$(GATE_RTL_UNITS)))))$(1)
GATE_XRESET_ARGS  = --netlist $(call GATE_PORTS_OF,$(GATE_DESIGN)) --design $(GATE_DESIGN) \
                    $(if $(filter $(SYN_TOP),$(GATE_DESIGN)),--control $(GATE_TOP_CONTROL) \
                      --low-in-reset $(GATE_TOP_LOW) --high-out-of-reset $(GATE_TOP_HIGH) \
                      --high $(GATE_TOP_INPUTS))

# Builds and runs the testbench in $(1) with the extra arguments $(2)
define gate-xreset-run
	@mkdir -p $(1)
	python3 syn/scripts/gate_xreset_tb.py $(GATE_XRESET_ARGS) $(2) > $(1)/tb.sv
	/usr/bin/time -f '%e s, %M kB' -o $(1)/build.time \
	  iverilog -g2012 -o $(1)/sim.vvp -s vgm_gate_xreset_tb \
	  $(GATE_CELLS)/asap7sc7p5t_*_RVT_*.v $(GATE_CELLS)/empty.v $(GATE_MODELS)/*.sv \
	  $(call GATE_NETLISTS_OF,$(GATE_DESIGN)) $(1)/tb.sv > $(1)/build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(1)/build.log | tail -n 20; \
	       echo "FAIL gate-xreset $(GATE_DESIGN) does not build, see $(1)/build.log"; exit 1; }
	@/usr/bin/time -f '%e s, %M kB' -o $(1)/run.time vvp -n $(1)/sim.vvp > $(1)/run.log 2>&1; \
	  grep -E '^(PASS|FAIL|INFO)' $(1)/run.log || echo "FAIL gate-xreset $(GATE_DESIGN) (no result line)"
endef

gate-xreset: $(GATE_MODELS)/.done $(call GATE_NETLISTS_OF,$(GATE_DESIGN))
	$(call gate-xreset-run,$(call GATE_XRESET_DIR),)
	@grep -q '^PASS' $(call GATE_XRESET_DIR)/run.log

# The same testbench with rst_n never asserted must fail, which shows that the
# checks see unknown values at all
gate-xreset-selftest: $(GATE_MODELS)/.done $(call GATE_NETLISTS_OF,$(GATE_DESIGN))
	$(call gate-xreset-run,$(call GATE_XRESET_DIR,-noreset),--no-reset)
	@grep -q '^FAIL gate-xreset $(GATE_DESIGN): [0-9]* checks failed' $(call GATE_XRESET_DIR,-noreset)/run.log \
	  && echo "PASS gate-xreset-selftest $(GATE_DESIGN): the run without reset fails" \
	  || { echo "FAIL gate-xreset-selftest $(GATE_DESIGN): the run without reset did not fail"; exit 1; }

# -----------------------------------------------------------------------------
# Tests on netlists, Verilator
# -----------------------------------------------------------------------------
# The generated files are compiled one at a time, because a compile of the
# grouped files of a netlist held about 2 GB per compiler.
GATE_VSIM_FLAGS := $(VSIM_FLAGS) -Wno-MULTIDRIVEN --output-groups 0
GATE_AXI_BIN    := $(GATE_BUILD)/axi/Vvgm_axi_rd

# The AXI read master's unit test on its netlist, which proves the flow on a
# small design
$(GATE_AXI_BIN): $(call GATE_FLAT,vgm_axi_rd) \
                 $(wildcard dv/axi/*) dv/common/tb_common.h
	@mkdir -p $(dir $@)
	$(VERILATOR) $(GATE_VSIM_FLAGS) --top-module vgm_axi_rd --Mdir $(dir $@) \
	  -CFLAGS -I$(abspath dv/common) -CFLAGS -I$(abspath dv/axi) \
	  $(call GATE_FLAT,vgm_axi_rd) $(abspath dv/axi/tb_axi_rd.cpp) \
	  > $(dir $@)build.log 2>&1 || { tail -n 40 $(dir $@)build.log; exit 1; }

gate-axi-rd: $(GATE_AXI_BIN)
	$(GATE_AXI_BIN) $(SIM_RUN) +cases=dv/tests/cases/axi_rd_runs.txt

# The top-level testbench on the netlist of the whole top. GATE_RTL_UNITS
# takes the listed units from the RTL instead, and GATE_RTL_GLUE=1 the eye
# wrappers and the reset synchronizer. Such a mixed build leaves its own
# folder, named after its RTL parts.
GATE_RTL_GLUE  ?= 0
GATE_TOP_PARTS  = $(foreach unit,$(GATE_NET_UNITS),$(call GATE_FLAT,$(unit))) \
                  $(if $(filter 1,$(GATE_RTL_GLUE)),,$(GATE_GLUE))
GATE_RTL_NAMES  = $(GATE_RTL_UNITS) $(if $(filter 1,$(GATE_RTL_GLUE)),$(SYN_TOP))
GATE_TOP_DIR    = $(GATE_BUILD)/top$(if $(strip $(GATE_RTL_NAMES)),-rtl-$(subst $(space),-,$(strip \
                    $(patsubst vgm_%,%,$(GATE_RTL_NAMES)))))
GATE_TOP_BIN    = $(GATE_TOP_DIR)/obj/Vtop

# RTL files of the parts that are not netlists. A netlist module replaces the
# file that defines the same module, and the other files stay, unused.
space := $(subst ,, )
comma := ,
GATE_NET_MODULES = $(GATE_NET_UNITS) $(if $(filter 1,$(GATE_RTL_GLUE)),,$(SYN_TOP))
GATE_RTL_FILES   = $(if $(strip $(GATE_RTL_NAMES)),$(filter-out \
                     $(shell grep -lE '^module ($(subst $(space),|,$(strip $(GATE_NET_MODULES))))\b' \
                       $(RTL_FILES)),$(RTL_FILES)))

# Verilator needs about 20 kB per cell, so with GATE_HIER=1 every unit netlist
# is verilated and compiled as a block of its own, once for both eyes, to keep
# the memory that one step needs within the largest unit's.
GATE_HIER ?= $(if $(filter 1,$(GATE_RTL_GLUE)),0,1)

# The glue netlist has no EYE parameter on the mesh fetchers, and the RTL glue
# sets it on a netlist that has none. It does not change the unit's logic.
$(GATE_BUILD)/top%/obj/Vtop: $(GATE_BUILD)/asap7_cells.v $(GATE_MODELS)/.done $(GATE_TOP_PARTS) \
                             $(RTL_FILES) $(wildcard dv/tb/* dv/model/*)
	@mkdir -p $(dir $@)
	@echo "$(GATE_NET_UNITS) $(if $(filter 1,$(GATE_RTL_GLUE)),,glue)" > $(dir $@)netlists.txt
	@{ echo '`verilator_config'; \
	   $(if $(filter 1,$(GATE_HIER)),for unit in $(GATE_NET_UNITS); do echo "hier_block -module \"$$unit\""; done;) \
	 } > $(dir $@)blocks.vlt
	/usr/bin/time -f '%e s, %M kB' -o $(dir $@)build.time \
	  $(VERILATOR) $(GATE_VSIM_FLAGS) -Wno-PINNOTFOUND --top-module vgm_lsr_top -Mdir $(dir $@) -o Vtop \
	  $(if $(filter 1,$(GATE_HIER)),--hierarchical) -CFLAGS -I$(CURDIR)/dv/tb -CFLAGS -I$(CURDIR)/dv/model \
	  $(dir $@)blocks.vlt $(GATE_BUILD)/asap7_cells.v $(GATE_MODELS)/*.sv $(GATE_RTL_FILES) $(GATE_TOP_PARTS) \
	  $(abspath $(TOP_TB_SRC) $(TOP_MODEL_SRC)) > $(dir $@)build.log 2>&1 \
	  || { tail -n 40 $(dir $@)build.log; exit 1; }

gate-run-%: $(GATE_TOP_BIN)
	@mkdir -p $(GATE_TOP_DIR)/logs
	@echo "gate-run-$*: netlists of $$(cat $(GATE_TOP_DIR)/obj/netlists.txt)$(if $(strip $(GATE_RTL_NAMES)),$(comma) RTL of $(strip $(GATE_RTL_NAMES)))"
	@/usr/bin/time -f '%e s, %M kB' -o $(GATE_TOP_DIR)/logs/$*.time \
	  $(GATE_TOP_BIN) +test=$* +case=$(TOP_CASES)/top_$*.txt +work=$(GATE_TOP_DIR)/work/$* $(SIM_RUN) \
	  > $(GATE_TOP_DIR)/logs/$*.log 2>&1; \
	  status=$$?; grep -E '^(PASS|FAIL)' $(GATE_TOP_DIR)/logs/$*.log || echo "FAIL gate $* (no result line, status $$status)"; \
	  exit $$status

gate-e2e: gate-run-e2e
