+incdir+${GM_ROOT}/rtl/include
${GM_ROOT}/rtl/common/gm_reset_sync.v
${GM_ROOT}/rtl/common/gm_clock_gate.v
${GM_ROOT}/rtl/common/gm_ram_sp.v
${GM_ROOT}/rtl/common/gm_ram_sp_flops.v
${GM_ROOT}/rtl/common/gm_ram_sp_tiled.v
${GM_ROOT}/rtl/common/gm_ram_1r1w.v
${GM_ROOT}/rtl/cfg/gm_cfg.v
${GM_ROOT}/rtl/iag/gm_iag.v
${GM_ROOT}/rtl/ftq/gm_ftq.v
${GM_ROOT}/rtl/ghm/gm_ghm.v
${GM_ROOT}/rtl/ras/gm_ras.v
${GM_ROOT}/rtl/cbp/gm_cbp.v
${GM_ROOT}/rtl/btb/gm_btb.v
${GM_ROOT}/rtl/ijp/gm_ijp.v
${GM_ROOT}/rtl/dip/gm_dip.v
${GM_ROOT}/rtl/icache/gm_icache.v
${GM_ROOT}/rtl/itlb/gm_itlb.v
${GM_ROOT}/rtl/align/gm_align.v
${GM_ROOT}/rtl/top/gm_ifu.v
