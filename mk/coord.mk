# =============================================================================
# coord.mk : coordinate generator and mesh fetcher unit tests
# =============================================================================
COORD_BUILD    := $(BUILD)/coord
COORD_RTL      := rtl/vgm_pkg.sv rtl/common/vgm_fifo.sv rtl/coord/vgm_coord_pkg.sv \
                  $(filter-out rtl/coord/vgm_coord_pkg.sv,$(wildcard rtl/coord/*.sv))
COORD_CHECKERS := rtl/checkers/vgm_fifo_checker.sv rtl/checkers/vgm_coord_gen_checker.sv
MESH_RTL       := rtl/vgm_pkg.sv rtl/common/vgm_ram_1r1w.sv rtl/mesh/vgm_mesh_fetch.sv
MESH_CHECKERS  := rtl/checkers/vgm_mesh_fetch_checker.sv
COORD_VFLAGS   := $(subst -j $(JOBS),-j 2,$(VSIM_FLAGS)) -CFLAGS -I$(CURDIR)/dv/coord -CFLAGS -I$(CURDIR)/dv/model \
                  -CFLAGS -I$(CURDIR)/dv/common

COORD_GEN_BIN  := $(COORD_BUILD)/gen/Vvgm_coord_gen
MESH_FETCH_BIN := $(COORD_BUILD)/mesh/Vvgm_mesh_fetch
COORD_MESH_BIN := $(COORD_BUILD)/pair/Vvgm_coord_mesh_harness

TEST_TARGETS   += test-coord

.PHONY: test-coord test-coord-gen test-coord-power-up test-mesh-fetch test-coord-mesh coord-table

$(COORD_GEN_BIN): $(COORD_RTL) $(COORD_CHECKERS) dv/coord/tb_coord_gen.cpp dv/coord/tb_coord_gen.vlt dv/common/tb_common.h dv/coord/tb_coord_ref.h dv/coord/tb_trace_check.h \
                  dv/model/vgm_warp.cpp dv/model/vgm_warp.h
	@mkdir -p $(COORD_BUILD)/gen
	$(VERILATOR) $(COORD_VFLAGS) --top-module vgm_coord_gen -Mdir $(COORD_BUILD)/gen \
	  dv/coord/tb_coord_gen.vlt $(COORD_RTL) $(COORD_CHECKERS) $(abspath dv/coord/tb_coord_gen.cpp dv/model/vgm_warp.cpp) \
	  > $(COORD_BUILD)/gen.log 2>&1 || { tail -n 40 $(COORD_BUILD)/gen.log; exit 1; }

$(MESH_FETCH_BIN): $(MESH_RTL) $(MESH_CHECKERS) dv/mesh/tb_mesh_fetch.cpp dv/common/tb_common.h
	@mkdir -p $(COORD_BUILD)/mesh
	$(VERILATOR) $(COORD_VFLAGS) --top-module vgm_mesh_fetch -Mdir $(COORD_BUILD)/mesh \
	  $(MESH_RTL) $(MESH_CHECKERS) $(abspath dv/mesh/tb_mesh_fetch.cpp) \
	  > $(COORD_BUILD)/mesh.log 2>&1 || { tail -n 40 $(COORD_BUILD)/mesh.log; exit 1; }

$(COORD_MESH_BIN): $(COORD_RTL) $(COORD_CHECKERS) rtl/common/vgm_ram_1r1w.sv rtl/mesh/vgm_mesh_fetch.sv \
                   $(MESH_CHECKERS) dv/coord/vgm_coord_mesh_harness.sv dv/coord/tb_coord_mesh.cpp \
                   dv/common/tb_common.h dv/coord/tb_coord_ref.h dv/model/vgm_warp.cpp dv/model/vgm_warp.h
	@mkdir -p $(COORD_BUILD)/pair
	$(VERILATOR) $(COORD_VFLAGS) --top-module vgm_coord_mesh_harness -Mdir $(COORD_BUILD)/pair \
	  $(COORD_RTL) rtl/common/vgm_ram_1r1w.sv rtl/mesh/vgm_mesh_fetch.sv $(COORD_CHECKERS) \
	  $(MESH_CHECKERS) dv/coord/vgm_coord_mesh_harness.sv \
	  $(abspath dv/coord/tb_coord_mesh.cpp dv/model/vgm_warp.cpp) \
	  > $(COORD_BUILD)/pair.log 2>&1 || { tail -n 40 $(COORD_BUILD)/pair.log; exit 1; }

test-coord-gen: $(COORD_GEN_BIN)
	$(COORD_GEN_BIN) $(SIM_RUN)

# The cell build's flops at a power-up state, set before the first clock edge
test-coord-power-up: $(COORD_GEN_BIN)
	$(COORD_GEN_BIN) $(SIM_RUN) +power_up

test-mesh-fetch: $(MESH_FETCH_BIN)
	$(MESH_FETCH_BIN) $(SIM_RUN)

test-coord-mesh: $(COORD_MESH_BIN)
	$(COORD_MESH_BIN) $(SIM_RUN)

test-coord: test-coord-gen test-coord-power-up test-mesh-fetch test-coord-mesh
	@echo "test-coord: passed"

# Seed table of the reciprocal, committed with its generator
COORD_FORMAT   := --port_declarations_indentation=indent --named_port_indentation=indent \
                  --formal_parameters_indentation=indent --named_parameter_indentation=indent

coord-table:
	python3 syn/gen/vgm_coord_recip_table.py rtl/coord/vgm_coord_recip_table.sv
	verible-verilog-format $(COORD_FORMAT) --inplace rtl/coord/vgm_coord_recip_table.sv

# Unit lint, the same rules as the top-level lint on this unit's files alone
.PHONY: lint-coord
lint-coord:
	$(VERILATOR) --lint-only -Wall rtl/vgm_lint.vlt $(COORD_RTL) $(COORD_CHECKERS) \
	  --top-module vgm_coord_gen --assert
	$(VERILATOR) --lint-only -Wall rtl/vgm_lint.vlt $(MESH_RTL) $(MESH_CHECKERS) \
	  --top-module vgm_mesh_fetch --assert
	slang --top vgm_coord_gen $(COORD_RTL) $(COORD_CHECKERS) --error-limit=50
	slang --top vgm_mesh_fetch $(MESH_RTL) $(MESH_CHECKERS) --error-limit=50

# The trace with 8-pixel segments, for comparison with the shipped 16
COORD_SEG8_BIN := $(COORD_BUILD)/seg8/Vvgm_coord_gen

.PHONY: coord-trace-seg8
$(COORD_SEG8_BIN): $(COORD_RTL) $(COORD_CHECKERS) dv/coord/tb_coord_gen.cpp dv/coord/tb_coord_gen.vlt \
                   dv/common/tb_common.h dv/coord/tb_coord_ref.h dv/coord/tb_trace_check.h \
                   dv/model/vgm_warp.cpp dv/model/vgm_warp.h
	@mkdir -p $(COORD_BUILD)/seg8
	$(VERILATOR) $(COORD_VFLAGS) -GSEG_PIXELS=8 -CFLAGS -DSEG_PIXELS=8 --top-module vgm_coord_gen \
	  -Mdir $(COORD_BUILD)/seg8 dv/coord/tb_coord_gen.vlt $(COORD_RTL) $(COORD_CHECKERS) \
	  $(abspath dv/coord/tb_coord_gen.cpp dv/model/vgm_warp.cpp) \
	  > $(COORD_BUILD)/seg8.log 2>&1 || { tail -n 40 $(COORD_BUILD)/seg8.log; exit 1; }

coord-trace-seg8: $(COORD_SEG8_BIN)
	$(COORD_SEG8_BIN) $(SIM_RUN)
