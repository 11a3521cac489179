VERILATE ?= verilator
GM_ROOT ?= $(CURDIR)

UNIT_CBP_DIR := $(GM_ROOT)/build/unit-cbp
UNIT_CBP_SRC := $(GM_ROOT)/dv/unit/cbp/gm_cbp_unit.cpp $(GM_ROOT)/dv/model/cbp/gm_cbp_model.cpp

.PHONY: unit-cbp
unit-cbp:
	@mkdir -p $(UNIT_CBP_DIR)
	@GM_ROOT=$(GM_ROOT) $(VERILATE) --cc --exe --build -j 4 --assert --x-assign unique \
	  --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --Mdir $(UNIT_CBP_DIR) -o Vgm_cbp_unit --top-module gm_cbp_unit_top \
	  -CFLAGS "-O2 -std=c++17 -I$(GM_ROOT)/dv/model/cbp" \
	  +incdir+$(GM_ROOT)/rtl/include \
	  $(GM_ROOT)/rtl/common/gm_ram_sp.v $(GM_ROOT)/rtl/common/gm_ram_sp_flops.v \
	  $(GM_ROOT)/rtl/common/gm_ram_sp_tiled.v -f $(GM_ROOT)/rtl/macros.f \
	  -f $(GM_ROOT)/rtl/cbp/gm_cbp.f $(GM_ROOT)/dv/sva/gm_cbp_sva.sv \
	  $(GM_ROOT)/dv/unit/cbp/gm_cbp_unit_top.v $(UNIT_CBP_SRC) > $(UNIT_CBP_DIR)/build.log 2>&1 || \
	  { tail -40 $(UNIT_CBP_DIR)/build.log; echo "unit-cbp: 0 passed, 1 failed"; exit 1; }
	@$(UNIT_CBP_DIR)/Vgm_cbp_unit
	@python3 $(GM_ROOT)/dv/unit/cbp/gm_cbp_tag_spread.py --check $(GM_ROOT)/rtl/include/gm_cbp_defs.vh
