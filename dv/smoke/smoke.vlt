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
public_flat_rd -module "gm_ftq" -var "gm_ftq_fdist_q"
public_flat_rd -module "gm_ftq" -var "gm_ftq_used"
public_flat_rd -module "gm_ftq" -var "gm_ftq_ent_valid"
