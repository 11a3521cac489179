VERILATE ?= verilator
GM_ROOT ?= $(CURDIR)
export GM_ROOT

UNIT_BTB_DIR := $(GM_ROOT)/build/unit-btb
UNIT_BTB_SIZES := 1024 4096 8192
UNIT_BTB_SRC := $(GM_ROOT)/dv/unit/btb/tb_btb.sv $(GM_ROOT)/dv/sva/gm_btb_sva.sv

.PHONY: unit-btb

unit-btb:
	@mkdir -p $(UNIT_BTB_DIR)
	@rm -f $(UNIT_BTB_DIR)/results.log
	@for n in $(UNIT_BTB_SIZES); do \
	  $(VERILATE) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	    -f $(GM_ROOT)/rtl/gm_ifu.f -f $(GM_ROOT)/rtl/macros.f $(UNIT_BTB_SRC) \
	    --top-module tb_btb -GBTB_ENTRIES=$$n -Mdir $(UNIT_BTB_DIR)/obj_$$n -o tb_btb \
	    > $(UNIT_BTB_DIR)/build_$$n.log 2>&1 \
	  && $(UNIT_BTB_DIR)/obj_$$n/tb_btb > $(UNIT_BTB_DIR)/run_$$n.log 2>&1; \
	  grep -h "^unit-btb (" $(UNIT_BTB_DIR)/run_$$n.log >> $(UNIT_BTB_DIR)/results.log \
	  || echo "unit-btb ($$n entries): 0 passed, 1 failed" >> $(UNIT_BTB_DIR)/results.log; \
	  grep -h "^PASS\|^FAIL\|ERROR\|Assertion" $(UNIT_BTB_DIR)/run_$$n.log | sed "s/^/  $$n: /" | head -30; \
	done
	@cat $(UNIT_BTB_DIR)/results.log
	@awk '{for (i = 1; i < NF; i++) { if ($$(i+1) ~ /^passed/) p += $$i; if ($$(i+1) ~ /^failed/) f += $$i }} \
	  END { printf "unit-btb: %d passed, %d failed\n", p, f; exit (f != 0 || p == 0) }' \
	  $(UNIT_BTB_DIR)/results.log
