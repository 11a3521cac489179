UNIT_FTQ_HERE := $(dir $(lastword $(MAKEFILE_LIST)))
GM_ROOT ?= $(abspath $(UNIT_FTQ_HERE)/../../..)
VERILATE ?= verilator
export GM_ROOT

UNIT_FTQ_OUT := $(GM_ROOT)/build/unit-ftq
UNIT_FTQ_SRC := $(GM_ROOT)/dv/unit/ftq/tb_ftq.cpp
UNIT_FTQ_RTL := -f $(GM_ROOT)/rtl/ftq/gm_ftq.f $(GM_ROOT)/dv/sva/gm_ftq_sva.sv
UNIT_FTQ_SIZES := 8 32

.PHONY: unit-ftq
unit-ftq:
	@rm -rf $(UNIT_FTQ_OUT)
	@mkdir -p $(UNIT_FTQ_OUT)
	@for ftq in $(UNIT_FTQ_SIZES); do \
	  idx=$$(awk "BEGIN{print log($$ftq)/log(2)}"); \
	  $(VERILATE) --cc --exe --build -j 4 --assert -O2 \
	    +incdir+$(GM_ROOT)/rtl/include $(UNIT_FTQ_RTL) --top-module gm_ftq \
	    -GFTQ_ENTRIES=$$ftq -GFTQ_IDX_W=$$idx \
	    -CFLAGS "-O1 -std=c++17 -I$(GM_ROOT)/dv/unit/ftq -DFTQ_N=$$ftq -DGM_INCLUDE_DIR=\\\"$(GM_ROOT)/rtl/include\\\"" \
	    --Mdir $(UNIT_FTQ_OUT)/ftq$$ftq -o tb_ftq $(UNIT_FTQ_SRC) \
	    > $(UNIT_FTQ_OUT)/ftq$$ftq.build.log 2>&1 \
	    || { cat $(UNIT_FTQ_OUT)/ftq$$ftq.build.log; echo "ftq$$ftq: 0 passed, 1 failed"; continue; }; \
	  $(UNIT_FTQ_OUT)/ftq$$ftq/tb_ftq || true; \
	done | tee $(UNIT_FTQ_OUT)/results.log
	@awk '/^ftq[0-9]+: [0-9]+ passed, [0-9]+ failed$$/ { pass += $$2; fail += $$4; runs++ } \
	  END { if (runs != 2) fail++; printf "unit-ftq: %d passed, %d failed\n", pass, fail; exit fail != 0 }' \
	  $(UNIT_FTQ_OUT)/results.log
