VERILATE ?= verilator

SMOKE_SRC := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SMOKE_ROOT := $(abspath $(SMOKE_SRC)/../..)
SMOKE_OUT := $(SMOKE_ROOT)/build/smoke
SMOKE_PROGRAMS := straight loop call nest table mixed
SMOKE_SIZES := default min max
SMOKE_SEEDS ?= 1 2
SMOKE_REFETCH_SEED ?= 3
SMOKE_FLAGS := --cc --exe --build -j 0 --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
	-Wno-style -Wno-UNOPTFLAT
SMOKE_DEPS := $(wildcard $(SMOKE_ROOT)/rtl/*/*.v $(SMOKE_ROOT)/rtl/include/*.vh $(SMOKE_ROOT)/dv/sva/*.sv) \
	$(SMOKE_SRC)/tb_smoke.cpp $(SMOKE_SRC)/smoke.vlt

SMOKE_PARAMS_default := -CFLAGS -DFTQ_IDX_W=5
SMOKE_PARAMS_min := -GBTB_ENTRIES=1024 -GFTQ_ENTRIES=8 -GRAS_ENTRIES=8 -GIC_WAYS=2 -CFLAGS -DFTQ_IDX_W=3
SMOKE_PARAMS_max := -GBTB_ENTRIES=8192 -GFTQ_ENTRIES=64 -GRAS_ENTRIES=64 -GIC_WAYS=8 -CFLAGS -DFTQ_IDX_W=6

.PHONY: smoke smoke-trace

$(SMOKE_OUT)/%/Vgm_ifu: $(SMOKE_DEPS)
	@mkdir -p $(@D)
	@GM_ROOT=$(SMOKE_ROOT) $(VERILATE) $(SMOKE_FLAGS) --top-module gm_ifu -Mdir $(@D) -o Vgm_ifu \
	  -CFLAGS -O1 $(SMOKE_PARAMS_$*) $(SMOKE_SRC)/smoke.vlt -f $(SMOKE_ROOT)/rtl/gm_ifu.f \
	  -f $(SMOKE_ROOT)/rtl/macros.f $(SMOKE_ROOT)/dv/sva/*.sv $(SMOKE_SRC)/tb_smoke.cpp >$(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; echo "smoke: $* build failed"; exit 1; }

# every program at every size, with fixed L2 latency, then with random latency, out-of-order
# read data and decode stalls on each seed, and once more with refetches from the back end
smoke: $(foreach size,$(SMOKE_SIZES),$(SMOKE_OUT)/$(size)/Vgm_ifu)
	@pass=0; fail=0; \
	for size in $(SMOKE_SIZES); do \
	  for program in $(SMOKE_PROGRAMS); do \
	    for run in fixed $(addprefix random-,$(SMOKE_SEEDS)) refetch-$(SMOKE_REFETCH_SEED); do \
	      log=$(SMOKE_OUT)/$$size/$$program-$$run.log; \
	      case $$run in \
	        fixed) seed=1; flags= ;; \
	        random-*) seed=$${run#random-}; flags=+random ;; \
	        *) seed=$${run#refetch-}; flags="+random +refetch" ;; \
	      esac; \
	      timeout 300 $(SMOKE_OUT)/$$size/Vgm_ifu +program=$$program $$flags +seed=$$seed \
	        +verilator+rand+reset+2 +verilator+seed+$$seed >$$log 2>&1; \
	      echo "$$size: $$(grep -E '^(PASS|FAIL)' $$log || echo "FAIL $$program $$run (no result)")"; \
	      grep -E '^  (loop|cycle [0-9]+:)' $$log | head -5; \
	      if grep -q '^PASS' $$log; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	    done; \
	  done; \
	done; \
	echo "smoke: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# waveform build for debugging, run with +trace
$(SMOKE_OUT)/trace/Vgm_ifu: $(SMOKE_DEPS)
	@mkdir -p $(@D)
	GM_ROOT=$(SMOKE_ROOT) $(VERILATE) $(SMOKE_FLAGS) --trace-fst --top-module gm_ifu -Mdir $(@D) -o Vgm_ifu \
	  -CFLAGS "-O1 -DFTQ_IDX_W=5" $(SMOKE_SRC)/smoke.vlt -f $(SMOKE_ROOT)/rtl/gm_ifu.f \
	  -f $(SMOKE_ROOT)/rtl/macros.f $(SMOKE_ROOT)/dv/sva/*.sv $(SMOKE_SRC)/tb_smoke.cpp >$(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; exit 1; }

smoke-trace: $(SMOKE_OUT)/trace/Vgm_ifu
