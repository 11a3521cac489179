${GM_ROOT}/rtl/btb/gm_btb.v
