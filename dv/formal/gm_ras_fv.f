${GM_ROOT}/rtl/ras/gm_ras.v
${GM_ROOT}/dv/formal/gm_ras_fv.sv
