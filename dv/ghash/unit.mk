# ime_ghash unit test, both shipped builds

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
VERILATOR_TB_FLAGS ?= --binary --timing --assert -Wall -Wno-SYNCASYNCNET -Wno-fatal -j $(JOBS)

GHASH_BUILD := $(BUILD)/ghash
GHASH_VEC   := $(GHASH_BUILD)/vectors
GHASH_FILES := -f rtl/common.f -f rtl/ime_ghash.f
GHASH_LINT_FILES := $(GHASH_FILES) syn/wrappers/ime_ghash_syn.sv
GHASH_SRC   := rtl/common.f rtl/ime_ghash.f $(shell cat rtl/common.f rtl/ime_ghash.f) \
               dv/ghash/tb_ime_ghash.sv
GHASH_BINS  := $(GHASH_BUILD)/large/tb $(GHASH_BUILD)/small/tb

TESTS += test-ghash

# Two data keys, 64 lines each, from the crypto reference
$(GHASH_VEC)/k1_pow_lh.hex: dv/common/crypto_ref.py
	@mkdir -p $(GHASH_VEC)
	$(PYTHON) dv/common/crypto_ref.py gcm --count 64 --seed 101 --out $(GHASH_VEC)/k0_gcm
	$(PYTHON) dv/common/crypto_ref.py powers --seed 101 --out $(GHASH_VEC)/k0_pow
	$(PYTHON) dv/common/crypto_ref.py gcm --count 64 --seed 102 --out $(GHASH_VEC)/k1_gcm
	$(PYTHON) dv/common/crypto_ref.py powers --seed 102 --out $(GHASH_VEC)/k1_pow

$(GHASH_BUILD)/%/tb: $(GHASH_SRC)
	@mkdir -p $(GHASH_BUILD)
	@echo "test-ghash: build $*"
	@$(VERILATOR) $(VERILATOR_TB_FLAGS) $(if $(filter small,$*),-DIME_TB_SMALL) $(GHASH_FILES) \
	  dv/ghash/tb_ime_ghash.sv --top-module tb_ime_ghash -Mdir $(GHASH_BUILD)/$* -o tb \
	  > $(GHASH_BUILD)/build_$*.log 2>&1 || { tail -n 40 $(GHASH_BUILD)/build_$*.log; exit 1; }

.PHONY: test-ghash lint-ghash
test-ghash: $(GHASH_VEC)/k1_pow_lh.hex
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j2 $(GHASH_BINS)
	@set -e; for b in large small; do \
	  echo "test-ghash: run $$b"; \
	  $(GHASH_BUILD)/$$b/tb +vectors=$(GHASH_VEC) +verilator+rand+reset+2 +verilator+seed+7 \
	    $(call cov_run,ghash_$$b); \
	done

# Verilator and slang lint and Yosys elaboration of both builds
lint-ghash:
	$(call unit_lint,$(GHASH_LINT_FILES),ime_ghash_syn,-Wno-SYNCASYNCNET,$(SMALL_PARAM))
	$(call unit_elab,$(GHASH_LINT_FILES),ime_ghash_syn,$(SMALL_PARAM))
