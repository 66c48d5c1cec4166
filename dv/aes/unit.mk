# ime_aes unit test, lint and elaboration for both shipped builds

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
AES_JOBS ?= $(JOBS)

AES_OUT := $(BUILD)/aes
AES_VECTORS := $(AES_OUT)/vectors
AES_RTL := rtl/common.f rtl/ime_aes.f
AES_SOURCES := $(shell cat $(AES_RTL)) $(AES_RTL) dv/aes/tb_ime_aes.sv
AES_LINT_FILES := -f rtl/common.f -f rtl/ime_aes.f syn/wrappers/ime_aes_syn.sv

# SYNCASYNCNET: assertions use the asynchronous reset in disable iff
AES_WAIVE := -Wno-SYNCASYNCNET

# The bench runs a few thousand cycles, so we compile the C++ without optimization
AES_TB_FLAGS := --binary $(COV_BUILD) --timing --assert -Wall $(AES_WAIVE) --timescale 1ns/1ps -j $(AES_JOBS) \
                --x-assign unique --x-initial unique \
                -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Two key sets, each with a data key and a tree key, one seed each
AES_KEY_SEEDS := s0_data:11 s0_tree:12 s1_data:21 s1_tree:22
AES_VECTOR_COUNT := 64

TESTS += test-aes

.PHONY: test-aes lint-aes elab-aes

$(AES_VECTORS)/done: dv/common/crypto_ref.py dv/aes/unit.mk
	@mkdir -p $(AES_VECTORS)
	@set -e; for pair in $(AES_KEY_SEEDS); do \
	  name=$${pair%%:*}; seed=$${pair##*:}; \
	  for cmd in aes gcm cmac; do \
	    $(PYTHON) dv/common/crypto_ref.py $$cmd --count $(AES_VECTOR_COUNT) --seed $$seed \
	      --out $(AES_VECTORS)/$${name}_$$cmd; \
	  done; \
	  $(PYTHON) dv/common/crypto_ref.py subkeys --seed $$seed --out $(AES_VECTORS)/$${name}_subkeys; \
	  $(PYTHON) dv/common/crypto_ref.py schedule --seed $$seed --out $(AES_VECTORS)/$${name}_schedule; \
	done
	@touch $@

$(AES_OUT)/large/Vtb: $(AES_SOURCES)
	$(VERILATOR) $(AES_TB_FLAGS) -f rtl/common.f -f rtl/ime_aes.f dv/aes/tb_ime_aes.sv \
	  --top-module tb_ime_aes -GSmall=0 -Mdir $(AES_OUT)/large -o Vtb

$(AES_OUT)/small/Vtb: $(AES_SOURCES)
	$(VERILATOR) $(AES_TB_FLAGS) -f rtl/common.f -f rtl/ime_aes.f dv/aes/tb_ime_aes.sv \
	  --top-module tb_ime_aes -GSmall=1 -Mdir $(AES_OUT)/small -o Vtb

test-aes: $(AES_VECTORS)/done $(AES_OUT)/large/Vtb $(AES_OUT)/small/Vtb
	$(AES_OUT)/large/Vtb +vectors=$(AES_VECTORS) +verilator+seed+7 +verilator+rand+reset+2 \
	  $(call cov_run,aes_large)
	$(AES_OUT)/small/Vtb +vectors=$(AES_VECTORS) +verilator+seed+7 +verilator+rand+reset+2 \
	  $(call cov_run,aes_small)

lint-aes:
	$(call unit_lint,$(AES_LINT_FILES),ime_aes_syn,$(AES_WAIVE),$(SMALL_PARAM))

elab-aes:
	$(call unit_elab,$(AES_LINT_FILES),ime_aes_syn,$(SMALL_PARAM))
