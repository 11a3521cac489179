${GM_ROOT}/rtl/iag/gm_iag.v
