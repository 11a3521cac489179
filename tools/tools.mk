# simulator: Verilator-compatible front end of the team's simulator
VERILATE ?= poppy verilate
SIM_RUN ?= poppy sim

# open-source simulator, used where line and branch coverage is measured
VERILATE_COVERAGE ?= verilator

# elaboration check: no latch, loop, undriven or multiply driven net
ELAB_CHECK = gatesyn lint --rules chip --no-latches --blackbox gm_clock_gate

# synthesis and equivalence
SYNTH = gatesyn
EQUIV = eqcheck
PNR_EXE = /usr/local/bin/laypnr

# the flow's tools must be installed; a missing one fails the run
.PHONY: check-tools
check-tools:
	@for tool in verilator slang verible-verilog-format poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# synthesis of the default build at the slow corner, macros as black boxes with their timing
ASAP7_LIB := $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(addprefix $(ASAP7_LIB)/,asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS := $(addprefix $(ASAP7_LIB)/,fakeram7_256x256.lib fakeram7_64x256.lib \
  fakeram_256x64.lib fakeram_256x128.lib)
SYNTH_TOP ?= gm_ifu
SYNTH_DIR = $(BUILD)/synth/$(SYNTH_TOP)

.PHONY: synth
synth:
	mkdir -p $(SYNTH_DIR)
	cd $(SYNTH_DIR) && TMPDIR=/tmp $(SYNTH) --top $(SYNTH_TOP) $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) \
	  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
	  --sdc $(GM_ROOT)/syn/gm_ifu.sdc --same-polarity --threads $(shell nproc) -D GM_SYNTH \
	  -o $(SYNTH_DIR)/netlist.v -f $(GM_ROOT)/rtl/gm_ifu.f $(SYNTH_ARGS) > $(SYNTH_DIR)/synth.log 2>&1
	grep -iE "slack|worst|area|cells" $(SYNTH_DIR)/synth.log | tail -20

# synthesis of one layout top with its stages kept for the equivalence check
# $(1) top module, $(2) output folder, $(3) parameters
# The units in PNR_PARTS_<top> stay modules with the ports of the RTL, each built in place with
# the times of the whole top, so that the equivalence check can take them one at a time.
PNR_SYNTH_THREADS ?= 3
pnr_keep = $(if $(PNR_PARTS_$(1)),$(addprefix --keep ,$(1) $(PNR_PARTS_$(1))) --in-place)
define pnr_synth
	mkdir -p $(2)
	cd $(2) && DESIGN_NAME=$(1) TMPDIR=/tmp nice -n 5 $(SYNTH) --top $(1) $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) \
	  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
	  --sdc $(GM_ROOT)/syn/gm_ifu.sdc --same-polarity --threads $(PNR_SYNTH_THREADS) -D GM_SYNTH $(3) $(call pnr_keep,$(1)) \
	  --stages $(2)/stages --stat $(2)/stat.txt -o $(2)/netlist.v -f $(GM_ROOT)/rtl/gm_ifu.f > $(2)/synth.log 2>&1
endef

# equivalence from reset of one mutant table row with the design
MUTANT_EQUIV = $(GM_ROOT)/tools/mutant_equiv.sh

# equivalence of a routed top with its RTL, in parts where synthesis kept units as modules;
# $(1) top, $(2) unit folder, $(3) parameters
define pnr_equiv
	GM_ROOT=$(GM_ROOT) EQUIV_PARTS="$(PNR_PARTS_$(1))" $(GM_ROOT)/tools/pnr_equiv.sh $(2) $(1) $(3)
endef

# the block for gate-level runs: the testbench's observation points are read by a black box,
# so synthesis keeps them, and the modules that hold them keep their hierarchy
GATE_SIM_FLAGS = -nospecify --timescale 1ps/1ps
define gate_synth
	mkdir -p $(1)
	cd $(1) && DESIGN_NAME=gm_ifu TMPDIR=/tmp nice -n 5 $(SYNTH) --top gm_ifu $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) \
	  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
	  --sdc $(GM_ROOT)/syn/gm_ifu.sdc --same-polarity --threads $(PNR_SYNTH_THREADS) -D GM_SYNTH \
	  --keep gm_ifu --keep gm_iag --keep gm_cbp --keep gm_cbp_train --keep gm_btb --keep gm_btb_train \
	  --keep gm_ghm --keep gm_ghm_trnq --keep gm_ras --keep gm_lp \
	  --blackbox gm_gate_observe \
	  --stat $(1)/stat.txt -o $(1)/netlist.v -f $(GM_ROOT)/rtl/gm_ifu.f \
	  $(GM_ROOT)/dv/gate/gm_gate_observe.v $(GM_ROOT)/dv/gate/gm_gate_bind.sv > $(1)/synth.log 2>&1
endef

# worst paths through the repair-cycle selection and the late way select, on the synthesized netlist
.PHONY: synth-paths
synth-paths:
	cd $(SYNTH_DIR) && PATHS_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" PATHS_NETLIST=$(SYNTH_DIR)/netlist.v \
	  PATHS_SDC=$(GM_ROOT)/syn/gm_ifu.sdc TMPDIR=/tmp $(SYNTH) $(GM_ROOT)/tools/synth_paths.tcl \
	  > $(SYNTH_DIR)/paths.log 2>&1
	grep -E "^==|slack|Startpoint|Endpoint" $(SYNTH_DIR)/paths.log
