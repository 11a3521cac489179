`verilator_config
public_flat_rd -module "gm_ifu" -var "gm_iag_rdr_*"
public_flat_rd -module "gm_ifu" -var "gm_iag_epoch"
public_flat_rd -module "gm_ifu" -var "gm_ftq_fetch_*"
public_flat_rd -module "gm_ifu" -var "gm_icache_fetch_*"
public_flat_rd -module "gm_ghm" -var "gm_ghm_obs_*"
public_flat_rd -module "gm_ras" -var "gm_ras_obs_*"
public_flat_rd -module "gm_ifu" -var "gm_iag_alloc_idx"
public_flat_rd -module "gm_ifu" -var "gm_ghm_trn_drop"
public_flat_rd -module "gm_ifu" -var "gm_ghm_trn_cbp_valid"
public_flat_rd -module "gm_ifu" -var "gm_cbp_trn_ready"
public_flat_rd -module "gm_ghm_trnq" -var "gm_ghm_used_t"
public_flat_rd -module "gm_ifu" -var "gm_btb_hit_p0"
