VERILATE ?= verilator

UNIT_ICACHE_DIR := $(BUILD)/unit-icache
UNIT_ICACHE_WAYS := 2 4 8
UNIT_ICACHE_SEEDS ?= 1 2 3
UNIT_ICACHE_SRC := \
	+incdir+$(GM_ROOT)/rtl/include \
	$(GM_ROOT)/rtl/common/gm_ram_sp.v \
	$(GM_ROOT)/rtl/common/gm_ram_sp_flops.v \
	$(GM_ROOT)/rtl/common/gm_ram_sp_tiled.v \
	-f $(GM_ROOT)/rtl/icache/gm_icache.f \
	-f $(GM_ROOT)/rtl/macros.f \
	$(GM_ROOT)/dv/sva/gm_icache_sva.sv
UNIT_ICACHE_DEPS := $(wildcard $(GM_ROOT)/rtl/icache/*.v) $(GM_ROOT)/dv/unit/icache/tb_icache.cpp \
	$(GM_ROOT)/dv/sva/gm_icache_sva.sv
UNIT_ITLB_SRC := \
	+incdir+$(GM_ROOT)/rtl/include \
	-f $(GM_ROOT)/rtl/itlb/gm_itlb.f \
	$(GM_ROOT)/dv/sva/gm_itlb_sva.sv
UNIT_ITLB_DEPS := $(wildcard $(GM_ROOT)/rtl/itlb/*.v) $(GM_ROOT)/dv/unit/icache/tb_itlb.cpp \
	$(GM_ROOT)/dv/sva/gm_itlb_sva.sv

.PHONY: unit-icache

$(UNIT_ICACHE_DIR)/ways%/Vgm_icache: $(UNIT_ICACHE_DEPS)
	@mkdir -p $(@D)
	$(VERILATE) --cc --exe --build -j 4 --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module gm_icache -GIC_WAYS=$* -Mdir $(@D) -o Vgm_icache \
	  -CFLAGS -O1 $(UNIT_ICACHE_SRC) $(GM_ROOT)/dv/unit/icache/tb_icache.cpp >$(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; exit 1; }

$(UNIT_ICACHE_DIR)/itlb/Vgm_itlb: $(UNIT_ITLB_DEPS)
	@mkdir -p $(@D)
	$(VERILATE) --cc --exe --build -j 4 --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module gm_itlb -Mdir $(@D) -o Vgm_itlb \
	  -CFLAGS -O1 $(UNIT_ITLB_SRC) $(GM_ROOT)/dv/unit/icache/tb_itlb.cpp >$(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; exit 1; }

UNIT_ICACHE_RUNS := $(foreach w,$(UNIT_ICACHE_WAYS),ways$(w)/Vgm_icache) itlb/Vgm_itlb

unit-icache: $(addprefix $(UNIT_ICACHE_DIR)/,$(UNIT_ICACHE_RUNS))
	@passed=0; failed=0; \
	for run in $(UNIT_ICACHE_RUNS); do \
	  for seed in $(UNIT_ICACHE_SEEDS); do \
	    dir=$(UNIT_ICACHE_DIR)/$$(dirname $$run); \
	    log=$$dir/run-$$seed.log; \
	    echo "$$(dirname $$run) seed $$seed"; \
	    $(UNIT_ICACHE_DIR)/$$run +seed=$$seed >$$log 2>&1; \
	    grep -v '^unit-i[a-z]*:' $$log; \
	    p=$$(grep -c '^PASS' $$log); \
	    f=$$(grep -c '^FAIL' $$log); \
	    grep -q '^unit-i[a-z]*:' $$log || f=$$((f + 1)); \
	    passed=$$((passed + p)); failed=$$((failed + f)); \
	  done; \
	done; \
	echo "unit-icache: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
