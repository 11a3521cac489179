VERILATE ?= verilator
BUILD ?= $(GM_ROOT)/build

UNIT_ALIGN_OUT := $(BUILD)/unit-align

.PHONY: unit-align
unit-align:
	@mkdir -p $(UNIT_ALIGN_OUT)
	$(VERILATE) --cc --exe --build -j 4 --assert -Wno-fatal -Wno-lint -Wno-style \
	  -CFLAGS -O1 --top-module gm_align -Mdir $(UNIT_ALIGN_OUT) -o tb_align \
	  -f $(GM_ROOT)/rtl/gm_ifu.f -f $(GM_ROOT)/rtl/macros.f \
	  $(GM_ROOT)/dv/sva/gm_align_sva.sv $(GM_ROOT)/dv/unit/align/tb_align.cpp >/dev/null
	$(UNIT_ALIGN_OUT)/tb_align
