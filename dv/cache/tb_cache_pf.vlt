// =============================================================================
// tb_cache_pf.vlt : testbench access with the prefetch engine in place
// =============================================================================
`verilator_config

public_flat_rd -module "vgm_cache_queue" -var "count_q"
