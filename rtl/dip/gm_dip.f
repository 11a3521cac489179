${GM_ROOT}/rtl/dip/gm_dip_ret.v
${GM_ROOT}/rtl/dip/gm_dip.v
