# ime_mem_mst unit test, lint and elaboration for both shipped builds

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

MEM_MST_OUT := $(BUILD)/mem_mst
MEM_MST_RTL := rtl/common.f rtl/ime_meta.f
MEM_MST_SOURCES := $(shell cat $(MEM_MST_RTL)) $(MEM_MST_RTL) dv/common/ime_mem_model.sv \
                   dv/mem_mst/tb_ime_mem_mst.sv dv/common/ime_bench_tests.svh
MEM_MST_LINT_FILES := -f rtl/common.f -f rtl/ime_meta.f dv/mem_mst/ime_mem_mst_lint.sv

# SYNCASYNCNET: assertions use the asynchronous reset in disable iff
MEM_MST_WAIVE := -Wno-SYNCASYNCNET

# The bench runs a few ten thousand cycles, so the C++ is compiled without optimization
MEM_MST_TB_FLAGS := --binary $(COV_BUILD) --timing --assert -Wall $(MEM_MST_WAIVE) -Wno-fatal \
                    --timescale 1ns/1ps -j $(JOBS) --x-assign unique --x-initial unique \
                    -Idv/common -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += test-mem-mst

.PHONY: test-mem-mst lint-mem-mst elab-mem-mst

$(MEM_MST_OUT)/%/Vtb: $(MEM_MST_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(MEM_MST_TB_FLAGS) $(if $(filter small,$*),-DSMALL) -f rtl/common.f \
	  -f rtl/ime_meta.f dv/common/ime_mem_model.sv dv/mem_mst/tb_ime_mem_mst.sv \
	  --top-module tb_ime_mem_mst -Mdir $(@D) -o Vtb

test-mem-mst: $(MEM_MST_OUT)/large/Vtb $(MEM_MST_OUT)/small/Vtb
	$(MEM_MST_OUT)/large/Vtb +verilator+seed+7 +verilator+rand+reset+2 \
	  $(call cov_run,mem_mst_large)
	$(MEM_MST_OUT)/small/Vtb +verilator+seed+7 +verilator+rand+reset+2 \
	  $(call cov_run,mem_mst_small)

lint-mem-mst:
	$(call unit_lint,$(MEM_MST_LINT_FILES),ime_mem_mst_lint,$(MEM_MST_WAIVE),$(SMALL_DEFINE))

elab-mem-mst:
	$(call unit_elab,$(MEM_MST_LINT_FILES),ime_mem_mst_lint,$(SMALL_DEFINE))
