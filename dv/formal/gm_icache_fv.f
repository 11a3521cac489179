${GM_ROOT}/dv/formal/gm_ram_sp_fv.v
${GM_ROOT}/rtl/icache/gm_icache_victim.v
${GM_ROOT}/rtl/icache/gm_icache_lines.v
${GM_ROOT}/rtl/icache/gm_icache_mshr.v
${GM_ROOT}/rtl/icache/gm_icache.v
${GM_ROOT}/dv/formal/gm_icache_fv.sv
