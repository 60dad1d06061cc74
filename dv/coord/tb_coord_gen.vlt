// =============================================================================
// tb_coord_gen.vlt : cell build flops set by the power-up run
// =============================================================================
`verilator_config

public_flat_rw -module "vgm_coord_setup" -var "delta_valid_q"
public_flat_rw -module "vgm_coord_setup" -var "delta_qty_q"
public_flat_rw -module "vgm_coord_setup" -var "left_q"
public_flat_rw -module "vgm_coord_setup" -var "delta_q"
