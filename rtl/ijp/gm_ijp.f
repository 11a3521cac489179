${GM_ROOT}/rtl/ijp/gm_ijp.v
