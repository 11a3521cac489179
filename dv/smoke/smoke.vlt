`verilator_config

public_flat_rd -module "gm_ifu" -var "gm_iag_rdr_valid"
public_flat_rd -module "gm_ifu" -var "gm_iag_rdr_kind"
public_flat_rd -module "gm_ifu" -var "gm_iag_rdr_ftq_idx"
public_flat_rd -module "gm_ifu" -var "gm_icache_fetch_fire_f0"
public_flat_rd -module "gm_ifu" -var "gm_iag_adv_p0"
public_flat_rd -module "gm_ifu" -var "gm_ftq_fetch_valid_f0"
public_flat_rd -module "gm_ifu" -var "gm_ftq_fetch_idx_f0"
public_flat_rd -module "gm_ifu" -var "gm_ftq_fetch_pc_f0"
public_flat_rd -module "gm_ifu" -var "gm_icache_fetch_ready_f0"
public_flat_rd -module "gm_ifu" -var "gm_iag_alloc_idx"
public_flat_rd -module "gm_ifu" -var "gm_ftq_head_idx"
public_flat_rd -module "gm_ifu" -var "gm_iag_ftq_idx_p0"
public_flat_rd -module "gm_ifu" -var "gm_iag_valid_p0"
public_flat_rd -module "gm_ifu" -var "gm_iag_pc_p0"
public_flat_rd -module "gm_ifu" -var "gm_iag_rdr_fetch_idx"
public_flat_rd -module "gm_ifu" -var "gm_iag_rdr_fetch_offset"
public_flat_rd -module "gm_ifu" -var "gm_cbp_stall_p0"
public_flat_rd -module "gm_ifu" -var "gm_btb_stall_p0"
public_flat_rd -module "gm_ifu" -var "gm_ijp_stall_p0"
public_flat_rd -module "gm_ifu" -var "gm_dip_stall_p0"
public_flat_rd -module "gm_ifu" -var "gm_ghm_trn_urgent"
public_flat_rd -module "gm_ifu" -var "gm_ghm_trn_cbp_valid"
public_flat_rd -module "gm_ifu" -var "gm_cbp_trn_ready"
public_flat_rd -module "gm_ifu" -var "gm_ghm_trn_btb_valid"
public_flat_rd -module "gm_ifu" -var "gm_btb_trn_ready"
public_flat_rd -module "gm_ifu" -var "gm_ghm_trn_ijp_valid"
public_flat_rd -module "gm_ifu" -var "gm_ijp_trn_ready"
public_flat_rd -module "gm_ifu" -var "gm_ghm_trn_dip_valid"
public_flat_rd -module "gm_ifu" -var "gm_dip_trn_ready"
