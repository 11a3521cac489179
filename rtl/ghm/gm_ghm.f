${GM_ROOT}/rtl/ghm/gm_ghm.v
