${GM_ROOT}/rtl/align/gm_align.v
