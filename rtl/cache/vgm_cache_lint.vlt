// =============================================================================
// vgm_cache_lint.vlt : Verilator lint waivers for the texel cache build
// =============================================================================
`verilator_config

// The shared package holds parameters of every unit, and a cache-only build
// reads a few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/vgm_pkg.sv"

// Concurrent assertions of the bound checkers sample rst_n in disable iff,
// which Verilator counts as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/cache/vgm_texel_cache.sv"
