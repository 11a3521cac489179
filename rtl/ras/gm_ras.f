${GM_ROOT}/rtl/ras/gm_ras.v
