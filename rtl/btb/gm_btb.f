${GM_ROOT}/rtl/btb/gm_btb_merge.v
${GM_ROOT}/rtl/btb/gm_btb_wq.v
${GM_ROOT}/rtl/btb/gm_btb_train.v
${GM_ROOT}/rtl/btb/gm_btb.v
