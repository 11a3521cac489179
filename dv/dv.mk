DV_ROOT := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= build
DV_BUILD := $(BUILD)/dv
VERILATE ?= verilator
RISCV_CC ?= riscv64-unknown-elf-gcc
QEMU ?= qemu-system-riscv64
DV_CXX ?= g++
DV_CXXFLAGS ?= -O2 -std=c++17 -Wall
DV_JOBS ?= 2
GM_ROOT ?= $(CURDIR)
export GM_ROOT

DV_CASES := $(DV_ROOT)/tests/cases
DV_ASM_PROGRAMS := loops callret straddle smc vm_sv39 vm_sv48 bw_loop bw_unrolled bw_calls restart long_pattern mid_pattern span_sweep \
  btb_stride btb_skew switch_cycle switch_aligned restart_kinds restart_misfetch restart_fence restart_random \
  refetch_fault straight vm_itlb_churn ras_fill ras_fill_small ras_fill_large lp_counted lp_counted_multi \
  lp_two_close lp_diff_start lp_replace lp_owners \
  restart_misfetch_dense order_misfetch rest_misfetch return_chain lp_flush \
  tpf_kernel tpf_kernel_long tpf_sequences tpf_shared tpf_long lp_smc_moved \
  restart_return misfetch_older btb_two_ways lp_status loop_counts misfetch_older_loop axi_straddle lp_ser_runs ghm_clear lp_flush_runs
DV_TOP_PROGRAMS := top_sv39_32 top_sv39_16 top_sv39_straddle top_sv48_32 top_sv48_16 top_sv48_straddle \
  top_sv39_upper top_sv48_upper
DV_ASM_PROGRAMS += full_refetch full_refetch_vm full_return_far full_younger full_restart full_restart_vm top_m_32 top_m_straddle $(DV_TOP_PROGRAMS)
DV_C_PROGRAMS := calls rvc_dense quicksort hash_table bytecode huffman graph_search tokenizer long_history \
  deep_recursion
DV_PROGRAMS := $(DV_ASM_PROGRAMS) $(DV_C_PROGRAMS)
DV_ELFS := $(DV_PROGRAMS:%=$(DV_BUILD)/prog/%.elf)
DV_TRACES := $(DV_PROGRAMS:%=$(DV_BUILD)/trace/%.trace)

DV_TARGET_FLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -mno-relax -nostdlib -nostartfiles \
  -Wl,--no-warn-rwx-segments -T $(DV_CASES)/gm_test.ld -I$(DV_CASES)
DV_C_FLAGS := -O2 -ffreestanding -fno-inline

DV_MODEL_SOURCES := $(addprefix $(DV_ROOT)/model/,gm_rv.cpp gm_image.cpp gm_trace.cpp gm_refmodel.cpp gm_loop_model.cpp \
  gm_loop_trace.cpp gm_tpf_model.cpp)
DV_MODEL_HEADERS := $(wildcard $(DV_ROOT)/model/*.h)
DV_TB_SOURCES := $(wildcard $(DV_ROOT)/tb/*.cpp) $(addprefix $(DV_ROOT)/model/cbp/,gm_cbp_model.cpp gm_cbp_replay.cpp)
DV_TB_HEADERS := $(wildcard $(DV_ROOT)/tb/*.h) $(DV_ROOT)/tb/gm_tb.vlt $(GM_ROOT)/sw/include/gm_ifu_regs.h \
  $(DV_ROOT)/model/cbp/gm_cbp_model.h $(DV_ROOT)/model/cbp/gm_cbp_replay.h

# simulator builds, one per parameter set
DV_CONFIG_default :=
DV_CONFIG_small := -GBTB_ENTRIES=1024 -GFTQ_ENTRIES=8 -GRAS_ENTRIES=8 -GIC_WAYS=2
DV_CONFIG_large := -GBTB_ENTRIES=8192 -GFTQ_ENTRIES=64 -GRAS_ENTRIES=64 -GIC_WAYS=8
DV_CONFIGS := default small large
DV_CHECKERS = $(wildcard $(GM_ROOT)/dv/sva/*.sv)
DV_VERILATE_FLAGS = --cc --exe --build --assert --vpi --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT $(DV_ROOT)/tb/gm_tb.vlt \
  --top-module gm_ifu -f $(GM_ROOT)/rtl/gm_ifu.f -f $(GM_ROOT)/rtl/macros.f $(DV_CHECKERS) -j $(DV_JOBS) \
  -CFLAGS "-std=c++17 -I$(abspath $(DV_ROOT))/model -I$(abspath $(DV_ROOT))/tb -I$(abspath $(GM_ROOT))/sw/include" $(DV_COVERAGE_FLAGS)

.PHONY: dv-programs dv-traces dv-model dv-sim test-top test-model

dv-programs: $(DV_ELFS)
dv-traces: $(DV_TRACES)
dv-model: $(DV_BUILD)/bin/gm_refmodel $(DV_BUILD)/bin/gm_trace_conv
dv-sim: $(DV_CONFIGS:%=$(DV_BUILD)/sim_%/Vgm_ifu)

$(DV_BUILD)/prog/%.elf: $(DV_CASES)/%.S $(DV_CASES)/gm_test.h $(DV_CASES)/gm_test.ld $(DV_CASES)/vm_paging.S \
    $(DV_CASES)/lp_loops.h
	@mkdir -p $(@D)
	$(RISCV_CC) $(DV_TARGET_FLAGS) $< -o $@

# the shorter-span kernel is the long one with other values
$(DV_BUILD)/prog/mid_pattern.elf: $(DV_CASES)/long_pattern.S
$(DV_BUILD)/prog/ras_fill_small.elf $(DV_BUILD)/prog/ras_fill_large.elf: $(DV_CASES)/ras_fill.S
$(DV_BUILD)/prog/tpf_kernel_long.elf: $(DV_CASES)/tpf_kernel.S
$(DV_BUILD)/prog/tpf_shared.elf $(DV_BUILD)/prog/tpf_long.elf: $(DV_CASES)/tpf_sequences.S
$(DV_TOP_PROGRAMS:%=$(DV_BUILD)/prog/%.elf): $(DV_CASES)/top_space.S
$(DV_BUILD)/prog/full_refetch_vm.elf: $(DV_CASES)/full_refetch.S
$(DV_BUILD)/prog/full_restart_vm.elf: $(DV_CASES)/full_restart.S

$(DV_BUILD)/prog/%.elf: $(DV_CASES)/%.c $(DV_CASES)/gm_crt.S $(DV_CASES)/gm_test.h $(DV_CASES)/gm_test.ld
	@mkdir -p $(@D)
	$(RISCV_CC) $(DV_TARGET_FLAGS) $(DV_C_FLAGS) $(DV_CASES)/gm_crt.S $< -o $@

# the execution log streams through the converter, so no large log is kept
$(DV_BUILD)/trace/%.trace: $(DV_BUILD)/prog/%.elf $(DV_BUILD)/bin/gm_trace_conv
	@mkdir -p $(@D)
	set -o pipefail; timeout 120 $(QEMU) -M virt -m 2G -bios none -kernel $< -display none -serial none \
	  -monitor none -accel tcg,one-insn-per-tb=on -d exec,nochain,cpu,in_asm,int -D /dev/stdout \
	  | $(DV_BUILD)/bin/gm_trace_conv $< 0x80000000 > $@.partial
	mv $@.partial $@

$(DV_BUILD)/bin/gm_trace_conv: $(DV_ROOT)/model/gm_trace_conv.cpp $(DV_ROOT)/model/gm_image.cpp $(DV_ROOT)/model/gm_trace.cpp $(DV_MODEL_HEADERS)
	@mkdir -p $(@D)
	$(DV_CXX) $(DV_CXXFLAGS) $(DV_ROOT)/model/gm_trace_conv.cpp $(DV_ROOT)/model/gm_image.cpp $(DV_ROOT)/model/gm_trace.cpp -o $@

$(DV_BUILD)/bin/gm_refmodel: $(DV_MODEL_SOURCES) $(DV_ROOT)/model/gm_model_main.cpp $(DV_MODEL_HEADERS)
	@mkdir -p $(@D)
	$(DV_CXX) $(DV_CXXFLAGS) $(DV_MODEL_SOURCES) $(DV_ROOT)/model/gm_model_main.cpp -o $@

define DV_SIM_RULE
$(DV_BUILD)/sim_$(1)/Vgm_ifu: $(DV_TB_SOURCES) $(DV_TB_HEADERS) $(DV_MODEL_SOURCES) $(DV_MODEL_HEADERS) \
    $(shell find $(GM_ROOT)/rtl $(GM_ROOT)/dv/sva -name '*.v' -o -name '*.vh' -o -name '*.f' -o -name '*.sv' 2>/dev/null)
	@mkdir -p $(DV_BUILD)/sim_$(1)
	$(VERILATE) $(DV_VERILATE_FLAGS) $(DV_CONFIG_$(1)) --Mdir $(DV_BUILD)/sim_$(1)/obj \
	  -o $(abspath $(DV_BUILD))/sim_$(1)/Vgm_ifu \
	  $(abspath $(DV_TB_SOURCES)) $(abspath $(DV_MODEL_SOURCES))
endef
$(foreach config,$(DV_CONFIGS),$(eval $(call DV_SIM_RULE,$(config))))

# a prerequisite that does not build leaves its tests to fail in the runner, so the count is always printed
test-model:
	-$(MAKE) -k dv-model dv-traces
	bash $(DV_ROOT)/tb/run_top.sh --model-only $(DV_BUILD) $(DV_ROOT)/tests/cases/top_tests.list

test-top:
	-$(MAKE) -k dv-model dv-traces dv-sim
	bash $(DV_ROOT)/tb/run_top.sh $(DV_BUILD) $(DV_ROOT)/tests/cases/top_tests.list $(BUILD)/results/top.txt
