${GM_ROOT}/rtl/common/gm_wait_timer.v
${GM_ROOT}/rtl/ghm/gm_ghm_trnq.v
${GM_ROOT}/dv/formal/gm_ghm_fv.sv
