${GM_ROOT}/rtl/align/gm_align_ctdecode.v
${GM_ROOT}/rtl/align/gm_align_predecode.v
${GM_ROOT}/rtl/align/gm_align_target.v
${GM_ROOT}/rtl/align/gm_align_check.v
${GM_ROOT}/rtl/align/gm_align_ibuf.v
${GM_ROOT}/rtl/align/gm_align.v
