// =============================================================================
// tb_prefetch.vlt : lint waivers for the prefetch engine unit build
// =============================================================================
`verilator_config

// The unit build reads only a few constants of the two packages. The full
// build uses every one of them.
lint_off -rule UNUSEDPARAM -file "*rtl/vgm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cache/vgm_cache_pkg.sv"

// Concurrent assertions of the bound checker sample rst_n in disable iff,
// which Verilator counts as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET
