// =============================================================================
// tb_cache.vlt : queue occupancy visible to the testbench
// =============================================================================
`verilator_config

public_flat_rd -module "vgm_cache_queue" -var "count_q"
