VERILATE ?= verilator
BUILD ?= $(GM_ROOT)/build

UNIT_ALIGN_OUT := $(BUILD)/unit-align
UNIT_ALIGN_FTQ := 32 8

.PHONY: unit-align
unit-align:
	@for n in $(UNIT_ALIGN_FTQ); do \
	  mkdir -p $(UNIT_ALIGN_OUT)/ftq$$n; \
	  $(VERILATE) --cc --exe --build -j 4 --assert -Wno-fatal -Wno-lint -Wno-style \
	    -CFLAGS "-O1 -DFTQ_ENTRIES=$$n" -GFTQ_ENTRIES=$$n -GFTQ_IDX_W=$$(( n <= 8 ? 3 : 5 )) \
	    --top-module gm_align -Mdir $(UNIT_ALIGN_OUT)/ftq$$n -o tb_align \
	    -f $(GM_ROOT)/rtl/gm_ifu.f -f $(GM_ROOT)/rtl/macros.f \
	    $(GM_ROOT)/dv/sva/gm_align_sva.sv $(GM_ROOT)/dv/unit/align/tb_align.cpp \
	    > $(UNIT_ALIGN_OUT)/ftq$$n/build.log 2>&1 || { tail -20 $(UNIT_ALIGN_OUT)/ftq$$n/build.log; exit 1; }; \
	done
	@passed=0; failed=0; \
	for n in $(UNIT_ALIGN_FTQ); do \
	  $(UNIT_ALIGN_OUT)/ftq$$n/tb_align > $(UNIT_ALIGN_OUT)/ftq$$n/run.log 2>&1; \
	  grep -v '^unit-align:' $(UNIT_ALIGN_OUT)/ftq$$n/run.log; \
	  line=$$(grep '^unit-align:' $(UNIT_ALIGN_OUT)/ftq$$n/run.log); \
	  if [ -z "$$line" ]; then failed=$$((failed + 1)); \
	  else set -- $$line; passed=$$((passed + $$2)); failed=$$((failed + $$4)); fi; \
	done; \
	echo "unit-align: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
