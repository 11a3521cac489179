${GM_ROOT}/rtl/btb/gm_btb_train.v
${GM_ROOT}/rtl/btb/gm_btb.v
