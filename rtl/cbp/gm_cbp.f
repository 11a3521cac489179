${GM_ROOT}/rtl/cbp/gm_cbp_merge.v
${GM_ROOT}/rtl/cbp/gm_cbp_stages.v
${GM_ROOT}/rtl/cbp/gm_cbp_table.v
${GM_ROOT}/rtl/cbp/gm_cbp_bim.v
${GM_ROOT}/rtl/cbp/gm_cbp_train.v
${GM_ROOT}/rtl/cbp/gm_cbp_choose.v
${GM_ROOT}/rtl/cbp/gm_cbp.v
