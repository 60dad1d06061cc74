// =============================================================================
// tb_slice_enc.vlt : encoder signals read by the testbench
// =============================================================================
`verilator_config

public_flat_rd -module "vgm_slice_enc" -var "quant_out_valid_s5"
public_flat_rd -module "vgm_slice_enc" -var "quant_out_recon_s5"
public_flat_rd -module "vgm_slice_enc" -var "bitpack_chunk_done"
