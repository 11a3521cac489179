`verilator_config

public_flat_rd -module "gm_ifu" -var "gm_iag_rdr_valid"
public_flat_rd -module "gm_ifu" -var "gm_iag_rdr_kind"
public_flat_rd -module "gm_ifu" -var "gm_iag_rdr_ftq_idx"
public_flat_rd -module "gm_ifu" -var "gm_icache_fetch_fire_f0"
public_flat_rd -module "gm_ifu" -var "gm_iag_adv_p0"
