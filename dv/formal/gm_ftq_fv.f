${GM_ROOT}/rtl/ftq/gm_ftq_entry.v
${GM_ROOT}/rtl/ftq/gm_ftq_train.v
${GM_ROOT}/rtl/ftq/gm_ftq.v
${GM_ROOT}/dv/formal/gm_ftq_fv.sv
