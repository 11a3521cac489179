UNIT_TPF_HERE := $(dir $(lastword $(MAKEFILE_LIST)))
GM_ROOT ?= $(abspath $(UNIT_TPF_HERE)/../../..)
VERILATE ?= verilator
export GM_ROOT

UNIT_TPF_OUT := $(GM_ROOT)/build/unit-tpf
UNIT_TPF_RTL := $(GM_ROOT)/rtl/common/gm_ram_sp.v $(GM_ROOT)/rtl/common/gm_ram_sp_flops.v \
  $(GM_ROOT)/rtl/common/gm_ram_sp_tiled.v $(GM_ROOT)/rtl/common/gm_fifo.v -f $(GM_ROOT)/rtl/macros.f \
  -f $(GM_ROOT)/rtl/tpf/gm_tpf.f $(GM_ROOT)/dv/sva/gm_tpf_sva.sv $(GM_ROOT)/dv/sva/gm_fifo_sva.sv

# directed cases and three random seeds against the bench's own model of the specification; a
# build that fails or a run that does not reach its summary line counts as a failure
.PHONY: unit-tpf
unit-tpf:
	@rm -rf $(UNIT_TPF_OUT)
	@mkdir -p $(UNIT_TPF_OUT)
	@$(VERILATE) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	    -Wno-fatal -Wno-lint -Wno-style +incdir+$(GM_ROOT)/rtl/include $(UNIT_TPF_RTL) \
	    --top-module gm_tpf -CFLAGS "-O1 -std=c++17" --Mdir $(UNIT_TPF_OUT)/obj -o tb_tpf \
	    $(GM_ROOT)/dv/unit/tpf/tb_tpf.cpp > $(UNIT_TPF_OUT)/build.log 2>&1 \
	  || { tail -30 $(UNIT_TPF_OUT)/build.log; echo "unit-tpf: 0 passed, 1 failed"; exit 1; }
	@$(UNIT_TPF_OUT)/obj/tb_tpf +verilator+rand+reset+2 +verilator+seed+7 | tee $(UNIT_TPF_OUT)/results.log || true
	@awk '/^tpf: [0-9]+ passed, [0-9]+ failed$$/ { pass = $$2; fail = $$4; seen = 1 } \
	  END { if (!seen) { pass = 0; fail = 1 } printf "unit-tpf: %d passed, %d failed\n", pass, fail; \
	  exit (fail != 0 || pass == 0) }' $(UNIT_TPF_OUT)/results.log
