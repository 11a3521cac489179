VERILATE ?= verilator
BUILD ?= $(GM_ROOT)/build

UNIT_CFG_OUT := $(BUILD)/unit-cfg

.PHONY: unit-cfg
unit-cfg:
	@mkdir -p $(UNIT_CFG_OUT)
	$(VERILATE) --cc --exe --build -j 4 --assert --public-flat-rw -Wno-fatal -Wno-lint -Wno-style \
	  -CFLAGS -O1 --top-module gm_cfg -Mdir $(UNIT_CFG_OUT) -o tb_cfg \
	  -f $(GM_ROOT)/rtl/gm_ifu.f -f $(GM_ROOT)/rtl/macros.f \
	  $(GM_ROOT)/dv/sva/gm_cfg_sva.sv $(GM_ROOT)/dv/sva/gm_stat_counter_sva.sv \
	  $(GM_ROOT)/dv/unit/cfg/tb_cfg.cpp >/dev/null
	$(UNIT_CFG_OUT)/tb_cfg
