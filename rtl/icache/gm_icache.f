${GM_ROOT}/rtl/icache/gm_icache.v
