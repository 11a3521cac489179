`verilator_config

// the shared include files declare the whole set of fields, and each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*/rtl/include/*.vh"

// macro tiles are wider than the array, and the padding columns are read but not used
lint_off -rule UNUSEDSIGNAL -file "*/rtl/common/gm_ram_sp_tiled.v" -match "*gm_ram_rdata_pad*"
