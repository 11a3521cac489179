${GM_ROOT}/dv/formal/gm_ram_sp_fv.v
${GM_ROOT}/rtl/cbp/gm_cbp_stages.v
${GM_ROOT}/rtl/cbp/gm_cbp_bim.v
${GM_ROOT}/dv/formal/gm_cbp_bim_miter.sv
