// =============================================================================
// tb_cache_pf.vlt : testbench access with the prefetch engine in place
// =============================================================================
`verilator_config

public_flat_rd -module "vgm_cache_queue" -var "count_q"
public_flat_rd -module "vgm_texel_cache" -var "tag_mshr_alloc"
public_flat_rd -module "vgm_texel_cache" -var "tag_mshr_alloc_id"
public_flat_rd -module "vgm_texel_cache" -var "data_mshr_free"
public_flat_rd -module "vgm_texel_cache" -var "data_mshr_free_id"
public_flat_rd -module "vgm_texel_cache" -var "mshr_tag_free_count"
public_flat_rd -module "vgm_texel_cache" -var "prefetch_tag_probe_valid"
public_flat_rd -module "vgm_texel_cache" -var "tag_prefetch_probe_ready"
public_flat_rd -module "vgm_cache_tag" -var "probe_alloc"
public_flat_rd -module "vgm_cache_tag" -var "p1_bank_q"
public_flat_rd -module "vgm_cache_tag" -var "p1_valid_q"
public_flat_rd -module "vgm_cache_tag" -var "p1_first_q"
public_flat_rd -module "vgm_cache_tag" -var "p1_done"
public_flat_rd -module "vgm_cache_tag" -var "hit"
public_flat_rd -module "vgm_cache_tag" -var "probe_duplicate"
public_flat_rd -module "vgm_cache_tag" -var "win_accept"
public_flat_rd -module "vgm_cache_tag" -var "t1_valid_q"
