${GM_ROOT}/rtl/itlb/gm_itlb_lookup.v
${GM_ROOT}/rtl/itlb/gm_itlb.v
${GM_ROOT}/dv/formal/gm_itlb_fv.sv
