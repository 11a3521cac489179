${GM_ROOT}/rtl/iag/gm_iag_exit.v
${GM_ROOT}/rtl/iag/gm_iag_sel.v
${GM_ROOT}/rtl/iag/gm_iag_rdrq.v
${GM_ROOT}/rtl/iag/gm_iag_ckpt.v
${GM_ROOT}/rtl/iag/gm_iag_repair.v
${GM_ROOT}/rtl/iag/gm_iag.v
