# ime_recover unit test with the AES, GHASH and memory master units, lint and elaboration

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RECOVER_OUT := $(BUILD)/recover
RECOVER_RTL := rtl/common.f rtl/ime_aes.f rtl/ime_ghash.f rtl/ime_meta.f rtl/ime_recover.f
RECOVER_BENCH := dv/tb/ime_tb_base_pkg.sv dv/tb/ime_tb_if.sv dv/tb/ime_tb_pkg.sv \
                 dv/mem_mst/ime_mem_model.sv dv/recover/tb_ime_recover.sv
RECOVER_SOURCES := $(shell cat $(RECOVER_RTL)) $(RECOVER_RTL) $(RECOVER_BENCH) \
                   $(wildcard dv/tb/*.svh) dv/recover/unit.mk

# SYNCASYNCNET: assertions use the asynchronous reset in disable iff
RECOVER_WAIVE := -Wno-SYNCASYNCNET

# The bench runs some hundred thousand cycles, so the C++ is compiled without optimization
RECOVER_TB_FLAGS := --binary --timing --assert -Wall $(RECOVER_WAIVE) -Wno-fatal \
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
	$(RECOVER_OUT)/large/Vtb +verilator+seed+11 +verilator+rand+reset+2
	$(RECOVER_OUT)/small/Vtb +verilator+seed+11 +verilator+rand+reset+2

lint-recover:
	@set -e; for small in 0 1; do \
	  echo "lint: verilator ime_recover Small=$$small"; \
	  $(VERILATOR) --lint-only -Wall $(RECOVER_WAIVE) -f rtl/common.f -f rtl/ime_recover.f \
	    dv/recover/ime_recover_lint.sv --top-module ime_recover_lint -GSmall=$$small; \
	  echo "lint: slang ime_recover Small=$$small"; \
	  $(SLANG) -q -f rtl/common.f -f rtl/ime_recover.f dv/recover/ime_recover_lint.sv \
	    --top ime_recover_lint -G Small=$$small; \
	done

elab-recover:
	@mkdir -p $(RECOVER_OUT)
	@set -e; for small in 0 1; do \
	  echo "elab: yosys ime_recover Small=$$small"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(RECOVER_OUT)/elab_$$small.log -p "read_slang \
	    -f rtl/common.f -f rtl/ime_recover.f dv/recover/ime_recover_lint.sv \
	    --top ime_recover_lint -G Small=$$small; hierarchy -check -top ime_recover_lint; \
	    proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert"; \
	done
