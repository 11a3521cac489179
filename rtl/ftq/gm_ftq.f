${GM_ROOT}/rtl/ftq/gm_ftq.v
