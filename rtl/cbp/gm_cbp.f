${GM_ROOT}/rtl/cbp/gm_cbp.v
