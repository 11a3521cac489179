FORMAL_HERE := $(dir $(lastword $(MAKEFILE_LIST)))
GM_ROOT ?= $(abspath $(FORMAL_HERE)/../..)
export GM_ROOT

FORMAL_OUT := $(GM_ROOT)/build/formal
FORMAL_RESULTS := $(GM_ROOT)/build/results/formal.txt
FORMAL_JOBS ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))
# wall-clock limit of one proof; CI runs the proofs beside the simulations, and on a loaded
# machine the slowest bounded proof took close to 180 s
FORMAL_TIMEOUT ?= 600

# proofs, then the simulation twins of every property; the run fails when any line fails
.PHONY: formal
formal:
	@rm -rf $(FORMAL_OUT)
	@mkdir -p $(FORMAL_OUT) $(dir $(FORMAL_RESULTS))
	python3 $(GM_ROOT)/dv/formal/run_formal.py --root $(GM_ROOT) --out $(FORMAL_OUT) \
	  --results $(FORMAL_RESULTS) --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) --sim "$(VERILATE)"

# run alone, the simulator command comes from the tool settings
ifndef VERILATE
include $(GM_ROOT)/tools/tools.mk
endif
