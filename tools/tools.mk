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
