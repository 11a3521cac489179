ACCURACY_PROGRAMS ?= loops calls rvc_dense straddle restart callret bw_loop bw_unrolled bw_calls quicksort hash_table \
  bytecode huffman graph_search tokenizer long_history loop_counts
# blocks between a prediction and its training in the model, the FTQ occupancy at commit (about 12) plus the
# training queue backlog (about 6) that the testbench reports for these programs
ACCURACY_DELAY ?= 18
# options of the model for a design study, for example --path3 0 --path2 0 --offsets 0,0,0,0, --loop 0 or
# --loop-turn 0 (the rule without the turn)
ACCURACY_MODEL_OPTIONS ?=
# options added to the simulator's command line; the design also runs with LP_EN set and cleared
# after a restart at the start, for the loop predictor's gain, unless the options clear LP_EN, and
# ACCURACY_TABLE_ONLY=1 prints the figures of the last run again without running anything
ACCURACY_RTL_OPTIONS ?=
export ACCURACY_MODEL_OPTIONS ACCURACY_RTL_OPTIONS
ACCURACY_SOURCES := $(DV_ROOT)/model/cbp/gm_cbp_accuracy.cpp $(DV_ROOT)/model/cbp/gm_cbp_model.cpp \
  $(DV_ROOT)/model/cbp/gm_lp_model.cpp $(DV_MODEL_SOURCES)

.PHONY: accuracy accuracy-model lp-model-check

$(DV_BUILD)/bin/gm_cbp_accuracy: $(ACCURACY_SOURCES) $(DV_MODEL_HEADERS) $(DV_ROOT)/model/cbp/gm_cbp_model.h \
  $(DV_ROOT)/model/cbp/gm_lp_model.h
	@mkdir -p $(@D)
	$(DV_CXX) $(DV_CXXFLAGS) -I$(DV_ROOT)/model $(ACCURACY_SOURCES) -o $@

$(DV_BUILD)/bin/gm_lp_check: $(DV_ROOT)/model/cbp/gm_lp_check.cpp $(DV_ROOT)/model/cbp/gm_lp_model.cpp \
  $(DV_ROOT)/model/cbp/gm_lp_model.h
	@mkdir -p $(@D)
	$(DV_CXX) $(DV_CXXFLAGS) $(DV_ROOT)/model/cbp/gm_lp_check.cpp $(DV_ROOT)/model/cbp/gm_lp_model.cpp -o $@

# directed cases of the loop predictor model against its specification
lp-model-check: $(DV_BUILD)/bin/gm_lp_check
	$(DV_BUILD)/bin/gm_lp_check

# a prerequisite that does not build leaves its programs without a figure, so the verdict is always printed
accuracy: lp-model-check
	-$(MAKE) -k $(ACCURACY_PROGRAMS:%=$(DV_BUILD)/prog/%.elf) $(ACCURACY_PROGRAMS:%=$(DV_BUILD)/trace/%.trace) \
	  $(DV_BUILD)/sim_default/Vgm_ifu $(DV_BUILD)/bin/gm_cbp_accuracy
	DV_JOBS=$(DV_JOBS) bash $(DV_ROOT)/model/cbp/gm_cbp_accuracy.sh $(DV_BUILD) $(ACCURACY_DELAY) $(ACCURACY_PROGRAMS)

# the model's ahead lookup against the reference only, for the indexing study
accuracy-model: lp-model-check
	$(MAKE) $(ACCURACY_PROGRAMS:%=$(DV_BUILD)/prog/%.elf) $(ACCURACY_PROGRAMS:%=$(DV_BUILD)/trace/%.trace) \
	  $(DV_BUILD)/bin/gm_cbp_accuracy
	ACCURACY_MODEL_ONLY=1 DV_JOBS=$(DV_JOBS) bash $(DV_ROOT)/model/cbp/gm_cbp_accuracy.sh $(DV_BUILD) \
	  $(ACCURACY_DELAY) $(ACCURACY_PROGRAMS)

# the loop predictor's gain in the design against the ahead model, branch by branch, split by the cause
# that the design's lookup shows; the design runs with the loop check, whose options go in LP_SHARE_OPTIONS
# (--loop-misfetch-lookup 0 for an RTL without the misfetch lookup)
LP_SHARE_PROGRAMS ?= loops restart tokenizer loop_counts
LP_SHARE_OPTIONS ?=
LP_SHARE_DIR := $(DV_BUILD)/lp_shares

.PHONY: lp-gain-shares
lp-gain-shares:
	$(MAKE) $(LP_SHARE_PROGRAMS:%=$(DV_BUILD)/prog/%.elf) $(LP_SHARE_PROGRAMS:%=$(DV_BUILD)/trace/%.trace) \
	  $(DV_BUILD)/sim_default/Vgm_ifu $(DV_BUILD)/bin/gm_cbp_accuracy
	@mkdir -p $(LP_SHARE_DIR)
	for program in $(LP_SHARE_PROGRAMS); do \
	  $(DV_BUILD)/bin/gm_cbp_accuracy --name model_$$program --elf $(DV_BUILD)/prog/$$program.elf \
	    --trace $(DV_BUILD)/trace/$$program.trace --delay $(ACCURACY_DELAY) --ahead \
	    --step-dump $(LP_SHARE_DIR)/$$program.model.txt > $(LP_SHARE_DIR)/$$program.ahead.out || exit 1; \
	done
	printf '%s\n' $(LP_SHARE_PROGRAMS) | xargs -P $(DV_JOBS) -I{} sh -c 'timeout 2400 $(DV_BUILD)/sim_default/Vgm_ifu \
	  --name share_{} --elf $(DV_BUILD)/prog/{}.elf --trace $(DV_BUILD)/trace/{}.trace --btb 4096 --ftq 32 --ras 32 \
	  --ways 4 --seed 1 --loop-check --loop-dump $(LP_SHARE_DIR)/{}.design.txt $(LP_SHARE_OPTIONS) \
	  > $(LP_SHARE_DIR)/{}.design.out 2> $(LP_SHARE_DIR)/{}.design.log; grep -E "^(PASS|FAIL) " $(LP_SHARE_DIR)/{}.design.out'
	python3 scripts/lp_gain_shares.py $(LP_SHARE_DIR) $(LP_SHARE_PROGRAMS)
