${GM_ROOT}/rtl/common/gm_ram_sp.v
${GM_ROOT}/rtl/common/gm_ram_sp_flops.v
${GM_ROOT}/rtl/common/gm_ram_sp_tiled.v
${GM_ROOT}/rtl/common/gm_fifo.v
${GM_ROOT}/rtl/macros/fakeram7_256x256.v
${GM_ROOT}/rtl/macros/fakeram7_64x256.v
${GM_ROOT}/rtl/macros/fakeram_256x64.v
${GM_ROOT}/rtl/macros/fakeram_256x128.v
${GM_ROOT}/rtl/tpf/gm_tpf_hist.v
${GM_ROOT}/rtl/tpf/gm_tpf_index.v
${GM_ROOT}/rtl/tpf/gm_tpf_stream.v
${GM_ROOT}/rtl/tpf/gm_tpf.v
${GM_ROOT}/dv/formal/gm_tpf_fv.sv
