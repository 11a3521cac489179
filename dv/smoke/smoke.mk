VERILATE ?= verilator

SMOKE_SRC := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SMOKE_ROOT := $(abspath $(SMOKE_SRC)/../..)
SMOKE_OUT := $(SMOKE_ROOT)/build/smoke
SMOKE_PROGRAMS := straight loop call table
SMOKE_MODES := fixed random
SMOKE_SEED ?= 1
SMOKE_FLAGS := --cc --exe --build -j 0 --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
	-Wno-style -Wno-UNOPTFLAT
SMOKE_DEPS := $(wildcard $(SMOKE_ROOT)/rtl/*/*.v $(SMOKE_ROOT)/rtl/include/*.vh $(SMOKE_ROOT)/dv/sva/*.sv) \
	$(SMOKE_SRC)/tb_smoke.cpp $(SMOKE_SRC)/smoke.vlt

.PHONY: smoke

$(SMOKE_OUT)/default/Vgm_ifu: $(SMOKE_DEPS)
	@mkdir -p $(@D)
	GM_ROOT=$(SMOKE_ROOT) $(VERILATE) $(SMOKE_FLAGS) --top-module gm_ifu -Mdir $(@D) -o Vgm_ifu \
	  -CFLAGS "-O1 -DFTQ_IDX_W=5" $(SMOKE_SRC)/smoke.vlt -f $(SMOKE_ROOT)/rtl/gm_ifu.f \
	  -f $(SMOKE_ROOT)/rtl/macros.f $(SMOKE_ROOT)/dv/sva/*.sv $(SMOKE_SRC)/tb_smoke.cpp >$(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; exit 1; }

smoke: $(SMOKE_OUT)/default/Vgm_ifu
	@pass=0; fail=0; \
	for program in $(SMOKE_PROGRAMS); do \
	  for mode in $(SMOKE_MODES); do \
	    log=$(SMOKE_OUT)/default/$$program-$$mode.log; \
	    flag=; [ $$mode = random ] && flag=+random; \
	    timeout 300 $(SMOKE_OUT)/default/Vgm_ifu +program=$$program $$flag +seed=$(SMOKE_SEED) \
	      +verilator+rand+reset+2 +verilator+seed+$(SMOKE_SEED) >$$log 2>&1; \
	    grep -v '^%' $$log | head -30; \
	    if grep -q '^PASS' $$log; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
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
