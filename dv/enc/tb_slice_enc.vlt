// =============================================================================
// tb_slice_enc.vlt : encoder signals read by the testbench
// =============================================================================
`verilator_config

public_flat_rd -module "vgm_slice_enc" -var "quant_out_valid_q"
public_flat_rd -module "vgm_slice_enc" -var "quant_out_recon_q"
public_flat_rd -module "vgm_slice_enc" -var "quant_out_count_q"
public_flat_rd -module "vgm_slice_enc" -var "quant_out_x_q"
public_flat_rd -module "vgm_slice_enc" -var "bitpack_chunk_done"
public_flat_rd -module "vgm_slice_enc" -var "group_phase_q"
public_flat_rd -module "vgm_slice_enc" -var "rate_qp_q"
public_flat_rd -module "vgm_enc_quant" -var "mode"
public_flat_rd -module "vgm_enc_quant" -var "cost"
public_flat_rd -module "vgm_slice_enc" -var "rate_mid_qp_q"
