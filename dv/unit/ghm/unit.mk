VERILATE ?= verilator
GM_ROOT ?= $(CURDIR)

UNIT_GHM_DIR := $(GM_ROOT)/build/unit-ghm
UNIT_GHM_FTQ := 32 8 64
UNIT_GHM_SEEDS := 1 2
UNIT_GHM_SCENARIOS := hist_basic hist_redirect hist_clear queue_flow queue_full queue_flush queue_flush_full mixed_reset
UNIT_GHM_SOURCES := \
  $(GM_ROOT)/rtl/common/gm_ram_sp.v \
  $(GM_ROOT)/rtl/common/gm_ram_sp_flops.v \
  $(GM_ROOT)/rtl/common/gm_ram_sp_tiled.v \
  $(GM_ROOT)/rtl/common/gm_wait_timer.v \
  $(GM_ROOT)/dv/sva/gm_ghm_sva.sv \
  $(GM_ROOT)/dv/unit/ghm/tb_ghm.cpp
UNIT_GHM_FLAGS := --cc --exe --build -j 0 --assert --public-flat-rw --top-module gm_ghm \
  +incdir+$(GM_ROOT)/rtl/include -f $(GM_ROOT)/rtl/ghm/gm_ghm.f -f $(GM_ROOT)/rtl/macros.f \
  -CFLAGS -std=c++17 -CFLAGS -O1

.PHONY: unit-ghm
unit-ghm:
	@mkdir -p $(UNIT_GHM_DIR); \
	passed=0; failed=0; \
	for ftq in $(UNIT_GHM_FTQ); do \
	  case $$ftq in 8) idx=3;; 16) idx=4;; 32) idx=5;; 64) idx=6;; esac; \
	  dir=$(UNIT_GHM_DIR)/ftq$$ftq; \
	  if ! GM_ROOT=$(GM_ROOT) $(VERILATE) $(UNIT_GHM_FLAGS) -GFTQ_ENTRIES=$$ftq -GFTQ_IDX_W=$$idx \
	      -CFLAGS -DGM_FTQ_ENTRIES=$$ftq --Mdir $$dir -o Vtb_ghm $(UNIT_GHM_SOURCES) \
	      > $$dir.build.log 2>&1; then \
	    echo "unit-ghm: build for FTQ $$ftq failed, see $$dir.build.log"; \
	    for s in $(UNIT_GHM_SCENARIOS); do for seed in $(UNIT_GHM_SEEDS); do failed=$$((failed+1)); done; done; \
	    continue; \
	  fi; \
	  for s in $(UNIT_GHM_SCENARIOS); do \
	    for seed in $(UNIT_GHM_SEEDS); do \
	      log=$$dir/$$s.$$seed.log; \
	      if $$dir/Vtb_ghm --defs $(GM_ROOT)/rtl/include --scenario $$s --seed $$seed > $$log 2>&1 && grep -q "^PASS $$s" $$log; then \
	        passed=$$((passed+1)); echo "PASS ftq$$ftq $$s seed $$seed"; \
	      else \
	        failed=$$((failed+1)); echo "FAIL ftq$$ftq $$s seed $$seed"; tail -n 12 $$log; \
	      fi; \
	    done; \
	  done; \
	done; \
	echo "unit-ghm: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
