${GM_ROOT}/rtl/tpf/gm_tpf_hist.v
${GM_ROOT}/rtl/tpf/gm_tpf_index.v
${GM_ROOT}/rtl/tpf/gm_tpf_stream.v
${GM_ROOT}/rtl/tpf/gm_tpf.v
