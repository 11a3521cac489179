${GM_ROOT}/rtl/dip/gm_dip.v
