${GM_ROOT}/rtl/ghm/gm_ghm_fold.v
${GM_ROOT}/rtl/ghm/gm_ghm_recover.v
${GM_ROOT}/rtl/ghm/gm_ghm_insert.v
${GM_ROOT}/rtl/ghm/gm_ghm_hist.v
${GM_ROOT}/rtl/ghm/gm_ghm_trnq.v
${GM_ROOT}/rtl/ghm/gm_ghm.v
