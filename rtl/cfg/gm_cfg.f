${GM_ROOT}/rtl/cfg/gm_cfg.v
