`verilator_config
public_flat_rd -module "gm_ifu" -var "gm_iag_rdr_*"
public_flat_rd -module "gm_ifu" -var "gm_iag_epoch"
public_flat_rd -module "gm_ifu" -var "gm_ftq_fetch_*"
public_flat_rd -module "gm_ifu" -var "gm_icache_fetch_*"
public_flat_rd -module "gm_ghm" -var "gm_ghm_obs_*"
public_flat_rd -module "gm_ras" -var "gm_ras_obs_*"
public_flat_rd -module "gm_ifu" -var "gm_iag_alloc_idx"
public_flat_rd -module "gm_ifu" -var "gm_iag_adv_p0"
public_flat_rd -module "gm_ifu" -var "gm_ghm_trn_drop"
public_flat_rd -module "gm_ifu" -var "gm_ghm_trn_cbp_valid"
public_flat_rd -module "gm_ifu" -var "gm_ghm_trn_cbp_rec"
public_flat_rd -module "gm_ifu" -var "gm_cbp_trn_ready"
public_flat_rd -module "gm_ghm_trnq" -var "gm_ghm_used_t"
public_flat_rd -module "gm_ifu" -var "gm_*_stall_p0"
public_flat_rd -module "gm_ifu" -var "gm_ftq_room_p0"
public_flat_rd -module "gm_ifu" -var "gm_iag_valid_p0"
public_flat_rd -module "gm_iag" -var "gm_iag_wait_q"
public_flat_rd -module "gm_iag" -var "gm_iag_x_free"
public_flat_rd -module "gm_ghm_trnq" -var "gm_ghm_drops_t"
public_flat_rd -module "gm_ghm_trnq" -var "gm_ghm_head_t_q"
public_flat_rd -module "gm_ghm_trnq" -var "gm_ghm_read_t_q"
public_flat_rd -module "gm_cbp_train" -var "gm_cbp_rec_valid_q"
public_flat_rd -module "gm_cbp_train" -var "gm_cbp_trn_t"
public_flat_rd -module "gm_cbp_train" -var "gm_cbp_out_t"
public_flat_rd -module "gm_cbp_train" -var "gm_cbp_taken_t"
public_flat_rd -module "gm_cbp_train" -var "gm_cbp_op_need_t"
public_flat_rd -module "gm_cbp_train" -var "gm_cbp_op_ready_t"
public_flat_rd -module "gm_cbp_train" -var "gm_cbp_bop_need_t"
public_flat_rd -module "gm_cbp_train" -var "gm_cbp_bop_ready_t"
public_flat_rd -module "gm_btb_train" -var "gm_btb_accept"
public_flat_rd -module "gm_btb_train" -var "gm_btb_in_do_a"
public_flat_rd -module "gm_btb_train" -var "gm_btb_in_tgt_check"
public_flat_rd -module "gm_btb_train" -var "gm_btb_in_found"
public_flat_rd -module "gm_btb_train" -var "gm_btb_merge"
public_flat_rd -module "gm_btb_train" -var "gm_btb_in_b"
public_flat_rd -module "gm_btb_train" -var "gm_btb_rec_vld_t_q"
public_flat_rd -module "gm_iag" -var "gm_iag_noent"
public_flat_rd -module "gm_iag" -var "gm_iag_sel_dinfo"
public_flat_rd -module "gm_iag" -var "gm_iag_dinfo_valid"
public_flat_rd -module "gm_iag" -var "gm_iag_sel_hist_taken"
public_flat_rd -module "gm_ifu" -var "gm_cbp_taken_p0"
public_flat_rd -module "gm_ifu" -var "gm_btb_hit_p0"
public_flat_rd -module "gm_lp" -var "gm_*"
public_flat_rd -module "gm_iag" -var "gm_iag_idx_q"
public_flat_rd -module "gm_ifu" -var "gm_icache_tpf_*"
public_flat_rd -module "gm_ifu" -var "gm_tpf_*"
public_flat_rd -module "gm_tpf" -var "gm_tpf_*"
public_flat_rd -module "gm_iag" -var "gm_iag_way_hit"
public_flat_rd -module "gm_iag" -var "gm_iag_way_q"
