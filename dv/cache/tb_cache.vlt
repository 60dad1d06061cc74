// =============================================================================
// tb_cache.vlt : testbench access to the queue count and probe source
// =============================================================================
`verilator_config

public_flat_rd -module "vgm_cache_queue" -var "count_q"
public_flat_rw -module "vgm_cache_prefetch" -var "tb_probe_valid"
public_flat_rw -module "vgm_cache_prefetch" -var "tb_probe"
public_flat_rw -module "vgm_cache_prefetch" -var "tb_probe_frame"
public_flat_rw -module "vgm_cache_prefetch" -var "tb_unpin"
public_flat_rd -module "vgm_cache_prefetch" -var "tb_probe_ready"
public_flat_rd -module "vgm_cache_prefetch" -var "prefetch_tag_probe_valid"
