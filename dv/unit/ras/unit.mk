UNIT_RAS_HERE := $(dir $(lastword $(MAKEFILE_LIST)))
GM_ROOT ?= $(abspath $(UNIT_RAS_HERE)/../../..)
VERILATE ?= verilator
export GM_ROOT

UNIT_RAS_OUT := $(GM_ROOT)/build/unit-ras
UNIT_RAS_SRC := $(GM_ROOT)/dv/unit/ras/tb_ras.cpp
UNIT_RAS_RTL := -f $(GM_ROOT)/rtl/ras/gm_ras.f $(GM_ROOT)/dv/sva/gm_ras_sva.sv
UNIT_RAS_CONFIGS := 8:32 64:8

.PHONY: unit-ras
unit-ras:
	@rm -rf $(UNIT_RAS_OUT)
	@mkdir -p $(UNIT_RAS_OUT)
	@for config in $(UNIT_RAS_CONFIGS); do \
	  ras=$${config%%:*}; ftq=$${config##*:}; idx=$$(awk "BEGIN{print log($$ftq)/log(2)}"); \
	  $(VERILATE) --cc --exe --build -j 4 --assert -O2 \
	    +incdir+$(GM_ROOT)/rtl/include $(UNIT_RAS_RTL) --top-module gm_ras \
	    -GRAS_ENTRIES=$$ras -GFTQ_ENTRIES=$$ftq -GFTQ_IDX_W=$$idx \
	    -CFLAGS "-O1 -DRAS_N=$$ras -DFTQ_N=$$ftq" \
	    --Mdir $(UNIT_RAS_OUT)/ras$$ras -o tb_ras $(UNIT_RAS_SRC) \
	    > $(UNIT_RAS_OUT)/ras$$ras.build.log 2>&1 \
	    || { cat $(UNIT_RAS_OUT)/ras$$ras.build.log; echo "ras$$ras: 0 passed, 1 failed"; continue; }; \
	  $(UNIT_RAS_OUT)/ras$$ras/tb_ras || true; \
	done | tee $(UNIT_RAS_OUT)/results.log
	@awk '/^ras[0-9]+: [0-9]+ passed, [0-9]+ failed$$/ { pass += $$2; fail += $$4; runs++ } \
	  END { if (runs != 2) fail++; printf "unit-ras: %d passed, %d failed\n", pass, fail; exit fail != 0 }' \
	  $(UNIT_RAS_OUT)/results.log
