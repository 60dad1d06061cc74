# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================
VGM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM           = asap7
export DESIGN_NAME       ?= vgm_lsr_top
VGM_SOURCES              := $(addprefix $(VGM_ROOT)/,$(shell grep -v '^\s*$$' $(VGM_ROOT)/syn/vgm_lsr_syn.f))
export VERILOG_FILES      = $(VGM_SOURCES)
export SDC_FILE           = $(VGM_ROOT)/syn/constraint.sdc

# The texel cache's set count is a package constant, which no parameter can
# override. The layout of the cache at fewer sets reads VGM_CACHE_PKG, a copy
# of the package that mk/syn.mk writes, in place of the RTL one.
ifneq ($(and $(VGM_CACHE_PKG),$(filter vgm_texel_cache,$(DESIGN_NAME))),)
export VERILOG_FILES      = $(patsubst $(VGM_ROOT)/rtl/cache/vgm_cache_pkg.sv,$(VGM_CACHE_PKG),$(VGM_SOURCES))
endif

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Yosys's own generic abc pass is skipped. The flow maps to the library with
# its speed script afterwards, and adders come out as Kogge-Stone carry trees
# because the platform's full-adder map is left empty.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Every RAM is a wrapper instance, so any other unpacked array is a register
# file or a shift register and is built from flops. Without this option the
# front end infers memories from shift registers, which then trip the flow's
# memory size limit.
export SYNTH_SLANG_ARGS   = --no-implicit-memories

# -----------------------------------------------------------------------------
# Per-design synthesis
# -----------------------------------------------------------------------------
# A flat ABC run of the texel cache was stopped after 88 minutes without a
# result, so it keeps every submodule above SYNTH_MINIMUM_KEEP_SIZE as a module
# of its own and ABC maps each one separately. The coordinate generator runs
# flat, because Yosys stops with a segmentation fault on its hierarchical run.
VGM_HIERARCHICAL ?= vgm_texel_cache

# The coordinate generator is mapped with the area script, whose one mapping
# pass is several times faster than the five of the speed script.
VGM_ABC_AREA     ?= vgm_coord_gen

ifneq ($(filter $(DESIGN_NAME),$(VGM_HIERARCHICAL)),)
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000
endif
ifneq ($(filter $(DESIGN_NAME),$(VGM_ABC_AREA)),)
export ABC_AREA                = 1
endif

# -----------------------------------------------------------------------------
# Corners and macros
# -----------------------------------------------------------------------------
# The macro views have one timing corner, which is used at both corners.
VGM_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
             fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
             fakeram7_2048x39 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
             fakeram_256x64 fakeram_256x128 fakeram_512x8 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS    = $(foreach macro,$(VGM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS    = $(foreach macro,$(VGM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY    = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.55
export MACRO_PLACE_HALO   = 2 2

# -----------------------------------------------------------------------------
# Per-design layout
# -----------------------------------------------------------------------------
# The AXI read unit has 1,613 ports and 2,200 cells. At the default
# utilization its die edge holds only 1,192 pin positions, so the die is
# sized by its pins instead.
ifeq ($(DESIGN_NAME),vgm_axi_rd)
export CORE_UTILIZATION = 12
endif

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(VGM_ROOT)/syn/scripts/pnr_corners.tcl
