`verilator_config

// macro tiles are wider than the array, and the padding columns are read but not used
lint_off -rule UNUSEDSIGNAL -file "*/rtl/common/gm_ram_sp_tiled.v" -match "*gm_ram_rdata_pad*"
