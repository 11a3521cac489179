VERILATE ?= verilator
GM_ROOT ?= $(CURDIR)
export GM_ROOT

UNIT_BTB_DIR := $(GM_ROOT)/build/unit-btb
UNIT_BTB_SIZES := 1024 4096 8192
UNIT_BTB_SEEDS := 1 2 3
UNIT_BTB_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -f $(GM_ROOT)/rtl/gm_ifu.f -f $(GM_ROOT)/rtl/macros.f

.PHONY: unit-btb

# each bench prints a summary line "unit-...: N passed, N failed"; a bench that does not build
# or does not reach its summary counts as one failure
unit-btb:
	@mkdir -p $(UNIT_BTB_DIR)
	@rm -f $(UNIT_BTB_DIR)/results.log
	@for n in $(UNIT_BTB_SIZES); do \
	  rm -rf $(UNIT_BTB_DIR)/obj_btb_$$n; \
	  $(VERILATE) $(UNIT_BTB_FLAGS) $(GM_ROOT)/dv/unit/btb/tb_btb.sv $(GM_ROOT)/dv/sva/gm_btb_sva.sv \
	    --top-module tb_btb -GBTB_ENTRIES=$$n -Mdir $(UNIT_BTB_DIR)/obj_btb_$$n -o tb \
	    > $(UNIT_BTB_DIR)/build_btb_$$n.log 2>&1; \
	  for s in $(UNIT_BTB_SEEDS); do \
	    $(UNIT_BTB_DIR)/obj_btb_$$n/tb +seed=$$s > $(UNIT_BTB_DIR)/run_btb_$${n}_$$s.log 2>&1; \
	    grep -h "^unit-btb (" $(UNIT_BTB_DIR)/run_btb_$${n}_$$s.log >> $(UNIT_BTB_DIR)/results.log \
	    || echo "unit-btb ($$n entries, seed $$s): 0 passed, 1 failed" >> $(UNIT_BTB_DIR)/results.log; \
	    grep -h "^FAIL\|ERROR\|Assertion" $(UNIT_BTB_DIR)/run_btb_$${n}_$$s.log | sed "s/^/  btb $$n seed $$s: /" | head -20; \
	  done; \
	done
	@rm -rf $(UNIT_BTB_DIR)/obj_dip; \
	$(VERILATE) $(UNIT_BTB_FLAGS) $(GM_ROOT)/dv/unit/btb/tb_dip.sv $(GM_ROOT)/dv/sva/gm_dip_sva.sv \
	    --top-module tb_dip -Mdir $(UNIT_BTB_DIR)/obj_dip -o tb > $(UNIT_BTB_DIR)/build_dip.log 2>&1; \
	for s in $(UNIT_BTB_SEEDS); do \
	  $(UNIT_BTB_DIR)/obj_dip/tb +seed=$$s > $(UNIT_BTB_DIR)/run_dip_$$s.log 2>&1; \
	  grep -h "^unit-dip:" $(UNIT_BTB_DIR)/run_dip_$$s.log >> $(UNIT_BTB_DIR)/results.log \
	  || echo "unit-dip (seed $$s): 0 passed, 1 failed" >> $(UNIT_BTB_DIR)/results.log; \
	  grep -h "^FAIL\|ERROR\|Assertion" $(UNIT_BTB_DIR)/run_dip_$$s.log | sed "s/^/  dip seed $$s: /" | head -20; \
	done
	@cat $(UNIT_BTB_DIR)/results.log
	@awk '{for (i = 1; i < NF; i++) { if ($$(i+1) ~ /^passed/) p += $$i; if ($$(i+1) ~ /^failed/) f += $$i }} \
	  END { printf "unit-btb: %d passed, %d failed\n", p, f; exit (f != 0 || p == 0) }' \
	  $(UNIT_BTB_DIR)/results.log
