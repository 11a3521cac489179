GM_ROOT := $(CURDIR)
export GM_ROOT
BUILD ?= $(GM_ROOT)/build

include tools/tools.mk

RTL_F := rtl/gm_ifu.f
MACROS_F := rtl/macros.f
TOP := gm_ifu

# shipped builds: default sizes and the two range ends
BUILDS := default min max
PARAMS_default :=
PARAMS_min := -GBTB_ENTRIES=1024 -GFTQ_ENTRIES=8 -GRAS_ENTRIES=8 -GIC_WAYS=2
PARAMS_max := -GBTB_ENTRIES=8192 -GFTQ_ENTRIES=64 -GRAS_ENTRIES=64 -GIC_WAYS=8

.PHONY: all lint elab test unit test-top mutants coverage ci clean list-unit-tests
all: lint elab test

# lint
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	verilator --lint-only -Wall rtl/gm_ifu.vlt -f $(RTL_F) -f $(MACROS_F) --top-module $(TOP) $(PARAMS_$*)

# slang's default and extra warnings; its pedantic set flags every index product in
# Verilog-2005 part-selects as a type mismatch, so it is not used
lint-slang-%:
	slang -f $(RTL_F) -f $(MACROS_F) --top $(TOP) $(PARAMS_$*) -Wextra -Werror --error-limit 0

# elaboration check of each shipped build
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(ELAB_CHECK) --top $(TOP) $(PARAMS_$*) --ours rtl/macros/fakeram7_256x256.v --ours rtl/macros/fakeram7_64x256.v --ours rtl/macros/fakeram_256x64.v --ours rtl/macros/fakeram_256x128.v -f $(RTL_F)

# tests
-include dv/unit/*/unit.mk
-include dv/dv.mk
-include dv/smoke/smoke.mk
-include dv/model/cbp/accuracy.mk
-include dv/formal/formal.mk

UNIT_TESTS := $(sort $(patsubst dv/unit/%/unit.mk,unit-%,$(wildcard dv/unit/*/unit.mk)))

unit: $(UNIT_TESTS)

list-unit-tests:
	@echo $(UNIT_TESTS)

test: unit smoke test-top

# line and branch coverage of the top-level tests and the checkers' cover points, measured with
# the open-source simulator; a test that fails its checks still counts, a missing build does not
COV_BUILD := $(BUILD)/cov
coverage:
	$(MAKE) -k dv-model dv-traces || { echo "FAIL coverage: the reference model or a program trace did not build"; exit 1; }
	mkdir -p $(COV_BUILD)
	ln -sfn $(BUILD)/dv/prog $(COV_BUILD)/prog
	ln -sfn $(BUILD)/dv/trace $(COV_BUILD)/trace
	ln -sfn $(BUILD)/dv/bin $(COV_BUILD)/bin
	rm -rf $(COV_BUILD)/log
	$(MAKE) -j2 dv-sim DV_BUILD=$(COV_BUILD) VERILATE="$(VERILATE_COVERAGE)" \
	  DV_COVERAGE_FLAGS='--coverage-line --coverage-user -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"' \
	  || { echo "FAIL coverage: a coverage build of the simulator failed"; exit 1; }
	bash dv/tb/run_top.sh $(COV_BUILD) dv/tests/cases/top_tests.list $(COV_BUILD)/top.txt \
	  || echo "note: some top-level tests failed their checks (see $(COV_BUILD)/top.txt); their coverage is counted"
	python3 scripts/coverage.py $(COV_BUILD)/log 90 --list dv/tests/cases/top_tests.list --results $(COV_BUILD)/top.txt

ci:
	./scripts/ci.sh

clean:
	rm -rf $(BUILD)

# deliberate test bugs, applied to copies
mutants:
	python3 scripts/mutants.py run $(MUTANT_TESTS)
