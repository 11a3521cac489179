+incdir+${GM_ROOT}/rtl/include
${GM_ROOT}/rtl/common/gm_reset_sync.v
${GM_ROOT}/rtl/common/gm_clock_gate.v
${GM_ROOT}/rtl/common/gm_ram_sp.v
${GM_ROOT}/rtl/common/gm_ram_sp_flops.v
${GM_ROOT}/rtl/common/gm_ram_sp_tiled.v
${GM_ROOT}/rtl/common/gm_ram_1r1w.v
${GM_ROOT}/rtl/common/gm_wait_timer.v
${GM_ROOT}/rtl/common/gm_fifo.v
${GM_ROOT}/rtl/common/gm_stat_counter.v
-f ${GM_ROOT}/rtl/cfg/gm_cfg.f
-f ${GM_ROOT}/rtl/iag/gm_iag.f
-f ${GM_ROOT}/rtl/ftq/gm_ftq.f
-f ${GM_ROOT}/rtl/ghm/gm_ghm.f
-f ${GM_ROOT}/rtl/ras/gm_ras.f
-f ${GM_ROOT}/rtl/cbp/gm_cbp.f
-f ${GM_ROOT}/rtl/btb/gm_btb.f
-f ${GM_ROOT}/rtl/ijp/gm_ijp.f
-f ${GM_ROOT}/rtl/dip/gm_dip.f
-f ${GM_ROOT}/rtl/lp/gm_lp.f
-f ${GM_ROOT}/rtl/icache/gm_icache.f
-f ${GM_ROOT}/rtl/tpf/gm_tpf.f
-f ${GM_ROOT}/rtl/itlb/gm_itlb.f
-f ${GM_ROOT}/rtl/align/gm_align.f
${GM_ROOT}/rtl/top/gm_ifu.v
