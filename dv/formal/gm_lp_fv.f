${GM_ROOT}/rtl/lp/gm_lp_index.v
${GM_ROOT}/rtl/lp/gm_lp_train.v
${GM_ROOT}/rtl/lp/gm_lp_fix.v
${GM_ROOT}/rtl/lp/gm_lp.v
${GM_ROOT}/dv/formal/gm_lp_fv.sv
