VERILATE ?= verilator

UNIT_ICACHE_DIR := $(BUILD)/unit-icache
UNIT_ICACHE_WAYS := 2 4 8
UNIT_ICACHE_SEED ?= 1
UNIT_ICACHE_SRC := \
	+incdir+$(GM_ROOT)/rtl/include \
	$(GM_ROOT)/rtl/common/gm_ram_sp.v \
	$(GM_ROOT)/rtl/common/gm_ram_sp_flops.v \
	$(GM_ROOT)/rtl/common/gm_ram_sp_tiled.v \
	-f $(GM_ROOT)/rtl/icache/gm_icache.f \
	-f $(GM_ROOT)/rtl/macros.f \
	$(GM_ROOT)/dv/sva/gm_icache_sva.sv
UNIT_ICACHE_DEPS := $(wildcard $(GM_ROOT)/rtl/icache/*.v $(GM_ROOT)/dv/unit/icache/*.cpp) \
	$(GM_ROOT)/dv/sva/gm_icache_sva.sv

.PHONY: unit-icache

$(UNIT_ICACHE_DIR)/ways%/Vgm_icache: $(UNIT_ICACHE_DEPS)
	@mkdir -p $(@D)
	$(VERILATE) --cc --exe --build -j 4 --assert -Wno-fatal -Wno-lint -Wno-style \
	  --top-module gm_icache -GIC_WAYS=$* -Mdir $(@D) -o Vgm_icache \
	  -CFLAGS -O1 $(UNIT_ICACHE_SRC) $(GM_ROOT)/dv/unit/icache/tb_icache.cpp >$(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; exit 1; }

unit-icache: $(foreach w,$(UNIT_ICACHE_WAYS),$(UNIT_ICACHE_DIR)/ways$(w)/Vgm_icache)
	@passed=0; failed=0; \
	for w in $(UNIT_ICACHE_WAYS); do \
	  echo "IC_WAYS=$$w"; \
	  $(UNIT_ICACHE_DIR)/ways$$w/Vgm_icache +seed=$(UNIT_ICACHE_SEED) >$(UNIT_ICACHE_DIR)/ways$$w/run.log 2>&1; \
	  grep -v '^unit-icache:' $(UNIT_ICACHE_DIR)/ways$$w/run.log; \
	  p=$$(grep -c '^PASS' $(UNIT_ICACHE_DIR)/ways$$w/run.log); \
	  f=$$(grep -c '^FAIL' $(UNIT_ICACHE_DIR)/ways$$w/run.log); \
	  grep -q '^unit-icache:' $(UNIT_ICACHE_DIR)/ways$$w/run.log || f=$$((f + 1)); \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	done; \
	echo "unit-icache: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
