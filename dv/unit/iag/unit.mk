# gm_iag unit testbench
VERILATE ?= verilator

UNIT_IAG_SRC := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
UNIT_IAG_ROOT := $(abspath $(UNIT_IAG_SRC)/../../..)
UNIT_IAG_OUT := $(UNIT_IAG_ROOT)/build/unit-iag
UNIT_IAG_SIZES := 32 8 64
UNIT_IAG_FLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-Wno-UNOPTFLAT -j 4

.PHONY: unit-iag
unit-iag:
	@mkdir -p $(UNIT_IAG_OUT)
	@pass=0; fail=0; \
	for n in $(UNIT_IAG_SIZES); do \
	  dir=$(UNIT_IAG_OUT)/ftq$$n; \
	  if GM_ROOT=$(UNIT_IAG_ROOT) $(VERILATE) $(UNIT_IAG_FLAGS) --Mdir $$dir \
	      --top-module tb_iag_top -GFTQ_ENTRIES=$$n -CFLAGS "-O1 -DFTQ_N=$$n" \
	      -f $(UNIT_IAG_ROOT)/rtl/gm_ifu.f -f $(UNIT_IAG_ROOT)/rtl/macros.f \
	      $(UNIT_IAG_ROOT)/dv/sva/gm_iag_sva.sv $(UNIT_IAG_SRC)/tb_iag_top.sv \
	      $(UNIT_IAG_SRC)/tb_iag.cpp > $$dir.build.log 2>&1; then \
	    $$dir/Vtb_iag_top +verilator+rand+reset+2 +verilator+seed+$$n | tee $$dir.log; \
	    line=$$(grep '^tests:' $$dir.log); \
	    if [ -n "$$line" ]; then \
	      set -- $$line; pass=$$((pass + $$2)); fail=$$((fail + $$3)); \
	    else \
	      echo "ftq$$n: run did not finish"; fail=$$((fail + 1)); \
	    fi; \
	  else \
	    tail -20 $$dir.build.log; echo "ftq$$n: build failed"; fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "unit-iag: $$pass passed, $$fail failed"; \
	test $$fail -eq 0
