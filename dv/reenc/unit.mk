# ime_reenc unit test on both shipped builds, expected values from the reference model's crypto

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERILATOR_TB_FLAGS ?= --binary --timing --assert -Wall -Wno-SYNCASYNCNET -Wno-fatal -j $(JOBS)

REENC_BUILD := $(BUILD)/reenc
REENC_FILES := -f rtl/common.f -f rtl/ime_reenc.f
REENC_LINT_FILES := $(REENC_FILES) syn/wrappers/ime_reenc_syn.sv
REENC_BENCH := -Idv/tb -Idv/common dv/tb/ime_tb_base_pkg.sv dv/reenc/tb_ime_reenc.sv
REENC_SRC   := rtl/common.f rtl/ime_reenc.f $(shell cat rtl/common.f rtl/ime_reenc.f) \
               dv/tb/ime_tb_base_pkg.sv dv/tb/ime_tb_crypto.svh dv/reenc/tb_ime_reenc.sv \
               dv/common/ime_bench_checks.svh
REENC_BINS  := $(REENC_BUILD)/large/tb $(REENC_BUILD)/small/tb

TESTS += test-reenc

$(REENC_BUILD)/%/tb: $(REENC_SRC)
	@mkdir -p $(REENC_BUILD)
	@echo "test-reenc: build $*"
	@$(VERILATOR) $(VERILATOR_TB_FLAGS) $(if $(filter small,$*),-DIME_TB_SMALL) $(REENC_FILES) \
	  $(REENC_BENCH) --top-module tb_ime_reenc -Mdir $(REENC_BUILD)/$* -o tb \
	  > $(REENC_BUILD)/build_$*.log 2>&1 || { tail -n 40 $(REENC_BUILD)/build_$*.log; exit 1; }

.PHONY: test-reenc lint-reenc
test-reenc:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j2 $(REENC_BINS)
	@set -e; for b in large small; do \
	  echo "test-reenc: run $$b"; \
	  $(REENC_BUILD)/$$b/tb +seed=5 +verilator+rand+reset+2 +verilator+seed+5 \
	    $(call cov_run,reenc_$$b); \
	done

# Verilator and slang lint and Yosys elaboration of both builds
lint-reenc:
	$(call unit_lint,$(REENC_LINT_FILES),ime_reenc_syn,-Wno-SYNCASYNCNET,$(SMALL_PARAM))
	$(call unit_elab,$(REENC_LINT_FILES),ime_reenc_syn,$(SMALL_PARAM))
