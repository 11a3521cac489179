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
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) $(addprefix lint-checkers-,$(BUILDS))

lint-verilator-%:
	verilator --lint-only -Wall rtl/gm_ifu.vlt -f $(RTL_F) -f $(MACROS_F) --top-module $(TOP) $(PARAMS_$*)

# slang's default and extra warnings; its pedantic set flags every index product in
# Verilog-2005 part-selects as a type mismatch, so it is not used
lint-slang-%:
	slang -f $(RTL_F) -f $(MACROS_F) --top $(TOP) $(PARAMS_$*) -Wextra -Werror --error-limit 0

# the bound checkers in each build. A bind to a name that its module lacks, or one that leaves a
# checker port open, is an error, also in a file without default_nettype none around its binds.
# The checkers are not held to the RTL's -Wall, because its unused-signal and width warnings on
# them say nothing about their binds.
lint-checkers-%:
	verilator --lint-only --assert -Wno-lint -Wno-style -Wwarn-IMPLICIT -Werror-IMPLICIT -Wwarn-PINMISSING \
	  -Werror-PINMISSING rtl/gm_ifu.vlt -f $(RTL_F) -f $(MACROS_F) $(DV_CHECKERS) --top-module $(TOP) $(PARAMS_$*)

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
# programs, traces and the reference model are those of the top-level tests
# the hot code is compiled at -O1, where the rows ran about seven times faster than at -O0 for
# under twice the build time and gave the same coverage counts
COV_BUILD := $(BUILD)/cov
.PHONY: coverage-sim
coverage-sim:
	$(MAKE) -j2 dv-sim DV_BUILD=$(COV_BUILD) VERILATE="$(VERILATE_COVERAGE)" \
	  DV_COVERAGE_FLAGS='--coverage-line --coverage-user -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"' \
	  || { echo "FAIL coverage: a coverage build of the simulator failed"; exit 1; }

coverage:
	$(MAKE) -k dv-model dv-traces || { echo "FAIL coverage: the reference model or a program trace did not build"; exit 1; }
	mkdir -p $(COV_BUILD)
	ln -sfn $(BUILD)/dv/prog $(COV_BUILD)/prog
	ln -sfn $(BUILD)/dv/trace $(COV_BUILD)/trace
	ln -sfn $(BUILD)/dv/bin $(COV_BUILD)/bin
	rm -rf $(COV_BUILD)/log
	$(MAKE) coverage-sim
	bash dv/tb/run_top.sh $(COV_BUILD) dv/tests/cases/top_tests.list $(COV_BUILD)/top.txt \
	  || echo "note: some top-level tests failed their checks (see $(COV_BUILD)/top.txt); their coverage is counted"
	python3 scripts/coverage.py $(COV_BUILD)/log 90 --list dv/tests/cases/top_tests.list --results $(COV_BUILD)/top.txt \
	  --plan doc/test_plan.rst

ci:
	./scripts/ci.sh

clean:
	rm -rf $(BUILD)

# deliberate test bugs, applied to copies
mutants:
	python3 scripts/mutants.py run $(MUTANT_TESTS)

# surviving mutants proved equal to the design from reset (dv/mutants_survivors.txt); a row that
# changes the write data at a RAM macro pin while the macro is not written is counted as a
# difference by the equivalence check, so it is proved by a miter that compares written data only
MUTANT_SURVIVORS := dv/mutants_survivors.txt
MUTANT_EQUIV_CHECKS := $(shell awk -F'\t' '$$2 == "equivalence" {print $$1}' $(MUTANT_SURVIVORS))
MUTANT_MITERS := $(shell awk -F'\t' '$$2 == "miter" {print $$1}' $(MUTANT_SURVIVORS))
.PHONY: mutants-equiv
mutants-equiv:
	@mkdir -p $(BUILD)/results
	@{ for id in $(MUTANT_EQUIV_CHECKS); do $(MUTANT_EQUIV) $$id; done; \
	  for id in $(MUTANT_MITERS); do python3 dv/formal/run_miter.py $$id; done; } > $(BUILD)/results/mutants_equiv.txt
	@cat $(BUILD)/results/mutants_equiv.txt
	@test -s $(BUILD)/results/mutants_equiv.txt && ! grep -qv '^PASS' $(BUILD)/results/mutants_equiv.txt

# layout from one flow configuration and SDC (syn/): the whole block at the reduced sizes of
# the range end, which times every path between units, and each unit as its own top at its
# default size
FLOW_HOME ?= /opt/orfs/flow
PNR_BUILD := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_UNITS ?= gm_cfg gm_ras gm_iag gm_btb gm_icache gm_cbp gm_ijp gm_dip gm_itlb gm_align gm_ghm gm_ftq \
  $(if $(wildcard rtl/lp/gm_lp.f),gm_lp) gm_tpf

PNR_PARAMS_gm_ifu := $(PARAMS_min)
# synthesis keeps the units as modules, so that the routed block is proved equal to its RTL one
# unit at a time (see tools/README.rst)
PNR_PARTS_gm_ifu := $(PNR_UNITS)
PNR_FLOW_ARGS_gm_ifu := CORE_UTILIZATION=50
# the block's equivalence check is bounded in memory, so that on a shared machine it ends with
# no answer instead of running the machine out of memory
PNR_EQUIV_ENV_gm_ifu := EQUIV_BUDGET_S=3600 EQUIV_RSS_GB=12

# the final selection has 6,422 port bits beside eight RAM macros, and its global route
# ran out of tracks along the die edge at the common utilization, so its core is larger
PNR_FLOW_ARGS_gm_iag := CORE_UTILIZATION=25

# flow stages of one top; the netlist comes from synthesis, not from the flow's own
define pnr_flow
	nice -n 5 $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(GM_ROOT)/syn/config.mk \
	  DESIGN_NAME=$(1) WORK_HOME=$(PNR_BUILD)/$(1)/flow GM_PNR_DIR=$(PNR_BUILD)/$(1) \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) $(PNR_FLOW_ARGS_$(1)) $(2)
endef

.PHONY: pnr pnr-table pnr-units pnr-units-table
# the report runs after a failed equivalence check too, and fails for it
pnr:
	$(MAKE) pnr-flow-gm_ifu
	-$(MAKE) pnr-equiv-gm_ifu
	python3 scripts/pnr_report.py $(PNR_BUILD)/gm_ifu

pnr-table:
	python3 scripts/pnr_report.py --table $(PNR_BUILD) gm_ifu

# every unit runs even if one fails; the table then fails the target for any failed unit
pnr-units:
	-$(MAKE) -k $(addprefix pnr-unit-,$(PNR_UNITS))
	$(MAKE) pnr-units-table

pnr-units-table:
	python3 scripts/pnr_report.py --table $(PNR_BUILD) $(PNR_UNITS)

pnr-unit-%:
	$(MAKE) pnr-flow-$*
	-$(MAKE) pnr-equiv-$*
	python3 scripts/pnr_report.py $(PNR_BUILD)/$*

pnr-flow-%:
	rm -rf $(PNR_BUILD)/$*
	mkdir -p $(PNR_BUILD)/$*
	echo "$(PNR_PARAMS_$*)" > $(PNR_BUILD)/$*/params.txt
	git rev-parse --short HEAD > $(PNR_BUILD)/$*/commit.txt
	$(call pnr_synth,$*,$(PNR_BUILD)/$*/synth,$(PNR_PARAMS_$*))
	$(call pnr_flow,$*,finish) > $(PNR_BUILD)/$*/flow.log 2>&1

pnr-equiv-%:
	$(PNR_EQUIV_ENV_$*) $(call pnr_equiv,$*,$(PNR_BUILD)/$*,$(PNR_PARAMS_$*))

# gate-level runs of the synthesized block: one top-level test, and the reset from unknown state
GATE_BUILD := $(BUILD)/gate
GATE_TEST ?= smoke_loops
# the loop predictor's check runs beside the row's own, so its observation points are read too
GATE_CHECKS ?= --loop-check
GATE_CELL_MODELS := $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/,asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GATE_MODELS = $(GATE_CELL_MODELS) $(wildcard $(GM_ROOT)/rtl/macros/*.v) $(GM_ROOT)/dv/gate/gm_gate_observe.v
GATE_ROW = $(shell awk '$$1 == "$(GATE_TEST)"' dv/tests/cases/top_tests.list)

.PHONY: gate gate-top gate-reset
gate: gate-reset gate-top

$(GATE_BUILD)/synth/netlist.v: $(shell find rtl -name '*.v' -o -name '*.vh') dv/gate/gm_gate_bind.sv syn/gm_ifu.sdc tools/tools.mk
	$(call gate_synth,$(GATE_BUILD)/synth)

$(GATE_BUILD)/netlist_probes.v: $(GATE_BUILD)/synth/netlist.v dv/gate/gm_gate_bind.sv scripts/gate_probes.py
	python3 scripts/gate_probes.py $< dv/gate/gm_gate_bind.sv $@

$(GATE_BUILD)/sim/Vgm_ifu: $(GATE_BUILD)/netlist_probes.v $(DV_TB_SOURCES) $(DV_TB_HEADERS) $(DV_MODEL_SOURCES)
	mkdir -p $(GATE_BUILD)/sim
	nice -n 5 $(VERILATE) --cc --exe --build --assert --vpi --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT dv/tb/gm_tb.vlt --top-module gm_ifu \
	  $< $(GATE_MODELS) -j $(DV_JOBS) -CFLAGS "-std=c++17 -I$(GM_ROOT)/dv/model -I$(GM_ROOT)/dv/tb -I$(GM_ROOT)/sw/include" \
	  --Mdir $(GATE_BUILD)/sim/obj -o $(GATE_BUILD)/sim/Vgm_ifu \
	  $(abspath $(DV_TB_SOURCES)) $(abspath $(DV_MODEL_SOURCES))

# the row of the top-level list, run on the netlist with the default build's sizes
gate-top: $(GATE_BUILD)/sim/Vgm_ifu dv-model
	test -n "$(GATE_ROW)"
	$(MAKE) $(DV_BUILD)/prog/$(word 3,$(GATE_ROW)).elf $(DV_BUILD)/trace/$(word 3,$(GATE_ROW)).trace
	mkdir -p $(GATE_BUILD)/log
	nice -n 5 $(GATE_BUILD)/sim/Vgm_ifu --name $(GATE_TEST) --elf $(DV_BUILD)/prog/$(word 3,$(GATE_ROW)).elf \
	  --trace $(DV_BUILD)/trace/$(word 3,$(GATE_ROW)).trace --btb 4096 --ftq 32 --ras 32 --ways 4 \
	  $(wordlist 4,100,$(GATE_ROW)) $(GATE_CHECKS) > $(GATE_BUILD)/log/$(GATE_TEST).out 2> $(GATE_BUILD)/log/$(GATE_TEST).log
	grep -E '^(PASS|FAIL) ' $(GATE_BUILD)/log/$(GATE_TEST).out | tail -1 | grep '^PASS'

# from unknown state through the reset; the run without a reset must fail the same check
GATE_RESET_RUN = cd $(GATE_BUILD)/reset && nice -n 5 $(SIM_RUN) $(GATE_SIM_FLAGS) +incdir+$(GM_ROOT)/rtl/include \
  --top gm_gate_reset_tb $(GM_ROOT)/dv/gate/gm_gate_reset_tb.sv $(GATE_BUILD)/synth/netlist.v $(GATE_MODELS)
gate-reset: $(GATE_BUILD)/synth/netlist.v
	mkdir -p $(GATE_BUILD)/reset
	$(GATE_RESET_RUN) > $(GATE_BUILD)/reset/reset.log 2>&1
	grep '^PASS gate_reset' $(GATE_BUILD)/reset/reset.log
	! ($(GATE_RESET_RUN) +no_reset > $(GATE_BUILD)/reset/no_reset.log 2>&1)
	grep '^FAIL gate_reset' $(GATE_BUILD)/reset/no_reset.log
