${GM_ROOT}/rtl/itlb/gm_itlb.v
