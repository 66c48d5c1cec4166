# ime_line_dp unit test with the real ime_ghash, both shipped builds

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
VERILATOR_TB_FLAGS ?= --binary --timing --assert -Wall -Wno-SYNCASYNCNET -Wno-fatal -j $(JOBS)

LINE_DP_BUILD := $(BUILD)/line_dp
LINE_DP_VEC   := $(LINE_DP_BUILD)/vectors
LINE_DP_FILES := -f rtl/common.f -f rtl/ime_ghash.f -f rtl/ime_line_dp.f
LINE_DP_LINT_FILES := -f rtl/common.f -f rtl/ime_line_dp.f syn/wrappers/ime_line_dp_syn.sv
LINE_DP_BENCH := -Idv/common dv/line_dp/tb_ime_line_dp.sv
LINE_DP_SRC   := rtl/common.f rtl/ime_ghash.f rtl/ime_line_dp.f \
                 $(shell cat rtl/common.f rtl/ime_ghash.f rtl/ime_line_dp.f) \
                 dv/line_dp/tb_ime_line_dp.sv dv/common/ime_bench_checks.svh
LINE_DP_BINS  := $(LINE_DP_BUILD)/large/tb $(LINE_DP_BUILD)/small/tb

TESTS += test-line-dp

# 256 lines under one data key from the crypto reference. Their indices stay below the
# small build's largest region (2^27 lines), because the host slave never passes others on.
$(LINE_DP_VEC)/pow_h.hex: dv/common/crypto_ref.py dv/line_dp/gcm_cases.py
	@mkdir -p $(LINE_DP_VEC)
	$(PYTHON) dv/line_dp/gcm_cases.py --count 256 --seed 201 --line-bits 27 > $(LINE_DP_VEC)/cases.txt
	$(PYTHON) dv/common/crypto_ref.py gcm --in $(LINE_DP_VEC)/cases.txt --out $(LINE_DP_VEC)/gcm
	$(PYTHON) dv/common/crypto_ref.py powers --key $$(head -n 1 $(LINE_DP_VEC)/cases.txt | cut -d ' ' -f 1) \
	  --out $(LINE_DP_VEC)/pow

$(LINE_DP_BUILD)/%/tb: $(LINE_DP_SRC)
	@mkdir -p $(LINE_DP_BUILD)
	@echo "test-line-dp: build $*"
	@$(VERILATOR) $(VERILATOR_TB_FLAGS) $(if $(filter small,$*),-DIME_TB_SMALL) $(LINE_DP_FILES) \
	  $(LINE_DP_BENCH) --top-module tb_ime_line_dp -Mdir $(LINE_DP_BUILD)/$* -o tb \
	  > $(LINE_DP_BUILD)/build_$*.log 2>&1 || { tail -n 40 $(LINE_DP_BUILD)/build_$*.log; exit 1; }

.PHONY: test-line-dp lint-line-dp

test-line-dp: $(LINE_DP_VEC)/pow_h.hex
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j2 $(LINE_DP_BINS)
	@set -e; for b in large small; do \
	  echo "test-line-dp: run $$b"; \
	  $(LINE_DP_BUILD)/$$b/tb +vectors=$(LINE_DP_VEC) +verilator+rand+reset+2 +verilator+seed+11 \
	    $(call cov_run,line_dp_$$b); \
	done

# Verilator and slang lint and Yosys elaboration of both builds
lint-line-dp:
	$(call unit_lint,$(LINE_DP_LINT_FILES),ime_line_dp_syn,-Wno-SYNCASYNCNET,$(SMALL_PARAM))
	$(call unit_elab,$(LINE_DP_LINT_FILES),ime_line_dp_syn,$(SMALL_PARAM))

# Mutant row 38 sets the write side's AES request to ones before every field is assigned,
# so the request is the same logic. Yosys's equivalence checker proves it for both builds,
# in about six minutes, where eqy's one process a partition takes far longer.
.PHONY: eqy-line-dp-pad
eqy-line-dp-pad:
	$(PYTHON) scripts/mutant_eqy.py --row 38 --config dv/mutants/pad_req_38.equiv \
	  --param CFG=CfgLarge,CfgSmall --engine equiv --build $(BUILD)/eqy
