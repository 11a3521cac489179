UNIT_LP_HERE := $(dir $(lastword $(MAKEFILE_LIST)))
GM_ROOT ?= $(abspath $(UNIT_LP_HERE)/../../..)
VERILATE ?= verilator
export GM_ROOT

UNIT_LP_OUT := $(GM_ROOT)/build/unit-lp
UNIT_LP_SRC := $(GM_ROOT)/dv/unit/lp/tb_lp_top.sv $(GM_ROOT)/dv/unit/lp/tb_lp.cpp
UNIT_LP_RTL := -f $(GM_ROOT)/rtl/lp/gm_lp.f $(GM_ROOT)/dv/sva/gm_lp_sva.sv

# one bench with directed cases and three random seeds; a build that fails or a run that does
# not reach its summary line counts as a failure
.PHONY: unit-lp
unit-lp:
	@rm -rf $(UNIT_LP_OUT)
	@mkdir -p $(UNIT_LP_OUT)
	@$(VERILATE) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	    -Wno-fatal -Wno-lint -Wno-style +incdir+$(GM_ROOT)/rtl/include $(UNIT_LP_RTL) \
	    --top-module tb_lp_top -CFLAGS "-O1 -std=c++17" --Mdir $(UNIT_LP_OUT)/obj -o tb_lp \
	    $(UNIT_LP_SRC) > $(UNIT_LP_OUT)/build.log 2>&1 \
	  || { tail -30 $(UNIT_LP_OUT)/build.log; echo "unit-lp: 0 passed, 1 failed"; exit 1; }
	@$(UNIT_LP_OUT)/obj/tb_lp +verilator+rand+reset+2 +verilator+seed+7 | tee $(UNIT_LP_OUT)/results.log || true
	@awk '/^lp: [0-9]+ passed, [0-9]+ failed$$/ { pass = $$2; fail = $$4; seen = 1 } \
	  END { if (!seen) { pass = 0; fail = 1 } printf "unit-lp: %d passed, %d failed\n", pass, fail; \
	  exit (fail != 0 || pass == 0) }' $(UNIT_LP_OUT)/results.log
