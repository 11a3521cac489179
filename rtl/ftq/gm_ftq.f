${GM_ROOT}/rtl/ftq/gm_ftq_entry.v
${GM_ROOT}/rtl/ftq/gm_ftq_train.v
${GM_ROOT}/rtl/ftq/gm_ftq.v
