`verilator_config


// the table units take the common FTQ parameters from the top but index nothing by FTQ entry
lint_off -rule UNUSEDPARAM -file "*/rtl/cbp/gm_cbp.v" -match "*FTQ_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/btb/gm_btb.v" -match "*FTQ_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/ijp/gm_ijp.v" -match "*FTQ_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/dip/gm_dip.v" -match "*FTQ_*"
