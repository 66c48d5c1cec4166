# ime_recover unit test with the AES, GHASH and memory master units, lint and elaboration

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RECOVER_OUT := $(BUILD)/recover
RECOVER_RTL := rtl/common.f rtl/ime_aes.f rtl/ime_ghash.f rtl/ime_meta.f rtl/ime_recover.f
RECOVER_BENCH := dv/tb/ime_tb_base_pkg.sv dv/tb/ime_tb_if.sv dv/tb/ime_tb_pkg.sv \
                 dv/common/ime_mem_model.sv dv/recover/tb_ime_recover.sv
RECOVER_SOURCES := $(shell cat $(RECOVER_RTL)) $(RECOVER_RTL) $(RECOVER_BENCH) \
                   $(wildcard dv/tb/*.svh) dv/recover/unit.mk
RECOVER_LINT_FILES := -f rtl/common.f -f rtl/ime_recover.f syn/wrappers/ime_recover_syn.sv

# SYNCASYNCNET: assertions use the asynchronous reset in disable iff
RECOVER_WAIVE := -Wno-SYNCASYNCNET

# The bench runs some hundred thousand cycles, so the C++ is compiled without optimization.
# The top-level bench's performance monitor is not part of this bench.
RECOVER_TB_FLAGS := --binary $(COV_BUILD) --timing --assert -Wall $(RECOVER_WAIVE) -Wno-fatal \
                    +define+IME_TB_NO_PERF \
                    --timescale 1ns/1ps -j $(JOBS) --x-assign unique --x-initial unique \
                    -Idv/tb dv/tb/tb.vlt -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += test-recover

.PHONY: test-recover lint-recover elab-recover

$(RECOVER_OUT)/%/Vtb: $(RECOVER_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(RECOVER_TB_FLAGS) $(if $(filter small,$*),+define+IME_TB_SMALL) \
	  $(foreach f,$(RECOVER_RTL),-f $(f)) $(RECOVER_BENCH) --top-module tb_ime_recover \
	  -Mdir $(RECOVER_OUT)/$* -o Vtb > $(RECOVER_OUT)/build_$*.log 2>&1 || \
	  { tail -n 40 $(RECOVER_OUT)/build_$*.log; exit 1; }

test-recover: $(RECOVER_OUT)/large/Vtb $(RECOVER_OUT)/small/Vtb
	$(RECOVER_OUT)/large/Vtb +verilator+seed+11 +verilator+rand+reset+2 \
	  $(call cov_run,recover_large)
	$(RECOVER_OUT)/small/Vtb +verilator+seed+11 +verilator+rand+reset+2 \
	  $(call cov_run,recover_small)

lint-recover:
	$(call unit_lint,$(RECOVER_LINT_FILES),ime_recover_syn,$(RECOVER_WAIVE),$(SMALL_PARAM))

elab-recover:
	$(call unit_elab,$(RECOVER_LINT_FILES),ime_recover_syn,$(SMALL_PARAM))
