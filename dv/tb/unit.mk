# Top-level bench on both builds, and the check of the reference model's crypto

BUILD ?= build
VERILATOR ?= verilator
PYTHON ?= python3
TOP_LIST ?= $(BUILD)/ime.f

TB_TOP_OUT := $(BUILD)/tb_top
TB_TOP_BENCH := dv/tb/ime_tb_base_pkg.sv dv/tb/ime_tb_if.sv dv/tb/ime_tb_pkg.sv
# Properties of the formal proofs, bound into the design
TB_TOP_PROPS := dv/formal/ime_pverify_props.sv dv/formal/ime_tree_lvl_props.sv \
                dv/formal/ime_tree_lvl_buf_props.sv dv/formal/ime_csr_props.sv \
                dv/formal/ime_mode_props.sv dv/formal/ime_ctr_cache_props.sv \
                dv/formal/ime_root_props.sv dv/formal/bind_pverify.sv dv/formal/bind_tree.sv \
                dv/formal/bind_tree_buf.sv \
                dv/formal/bind_csr.sv dv/formal/bind_mode.sv dv/formal/bind_ctr_cache.sv \
                dv/formal/bind_root.sv dv/formal/ime_path_props.sv dv/formal/bind_path.sv \
                dv/formal/ime_axi_slv_props.sv dv/formal/bind_axi_slv.sv
TB_TOP_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh) dv/tb/unit.mk $(TB_TOP_PROPS)
TB_TOP_RTL := $(shell cat $(TOP_LIST) 2>/dev/null)

# Test cases (comma separated, or all), seed and extra plusargs, for example
#   make test-top-large TB_TOP_TEST=top_smoke,top_tamper_line TB_TOP_SEED=7
TB_TOP_TEST ?= all
TB_TOP_SEED ?= 1
TB_TOP_ARGS ?=

# The bench's own waivers are in dv/tb/tb.vlt, each with its reason. Warnings in the design
# are left in the build log and do not stop the bench, because the lint target owns them.
TB_TOP_FLAGS := --binary $(COV_BUILD) --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
                -j $(JOBS) --x-assign unique --x-initial unique -Idv/tb dv/tb/tb.vlt
TB_TOP_PLUSARGS := +seed=$(TB_TOP_SEED) +verilator+rand+reset+2 +verilator+seed+$(TB_TOP_SEED) \
                   $(TB_TOP_ARGS)
TB_TOP_RUN := +test=$(TB_TOP_TEST) $(TB_TOP_PLUSARGS)

TESTS += test-top-small test-top-large crypto-check

.PHONY: test-top-small test-top-large crypto-check

$(TB_TOP_OUT)/%/tb: $(TOP_LIST) $(TB_TOP_RTL) $(TB_TOP_SOURCES)
	@mkdir -p $(TB_TOP_OUT)/$*
	@echo "test-top-$*: build"
	@$(VERILATOR) $(TB_TOP_FLAGS) $(if $(filter small,$*),+define+IME_TB_SMALL) -f $(TOP_LIST) \
	  $(TB_TOP_BENCH) $(TB_TOP_PROPS) dv/tb/ime_tb_perf.sv dv/tb/tb_top.sv --top-module tb_top -Mdir $(TB_TOP_OUT)/$* -o tb \
	  > $(TB_TOP_OUT)/build_$*.log 2>&1 || { tail -n 40 $(TB_TOP_OUT)/build_$*.log; exit 1; }

# The known misses of the build (TOP_KNOWN_large or _small) hold here too
test-top-large: $(TB_TOP_OUT)/large/tb
	$< $(TB_TOP_RUN) +misses=$(call top_known_misses,large) $(call cov_run,top_large_single)

test-top-small: $(TB_TOP_OUT)/small/tb
	$< $(TB_TOP_RUN) +misses=$(call top_known_misses,small) $(call cov_run,top_small_single)

# The model's AES, GCM, GHASH and CMAC against the Python reference, and the image
# builder's tree entries recomputed by the reference
TB_CRYPTO_OUT := $(BUILD)/tb_top/crypto
TB_CRYPTO_COUNT := 64

$(TB_CRYPTO_OUT)/tb: $(TB_TOP_SOURCES)
	@mkdir -p $(TB_CRYPTO_OUT)
	@echo "crypto-check: build"
	@$(VERILATOR) $(TB_TOP_FLAGS) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  +define+IME_TB_NO_PERF rtl/ime_pkg.sv $(TB_TOP_BENCH) dv/tb/tb_crypto_check.sv --top-module tb_crypto_check \
	  -Mdir $(TB_CRYPTO_OUT) -o tb > $(TB_CRYPTO_OUT)/build.log 2>&1 || \
	  { tail -n 40 $(TB_CRYPTO_OUT)/build.log; exit 1; }

crypto-check: $(TB_CRYPTO_OUT)/tb
	@set -e; dir=$(TB_CRYPTO_OUT)/vectors; mkdir -p $$dir; \
	for cmd in aes gcm cmac; do \
	  $(PYTHON) dv/common/crypto_ref.py $$cmd --count $(TB_CRYPTO_COUNT) --seed 301 --out $$dir/$$cmd; \
	done; \
	$(PYTHON) dv/common/crypto_ref.py subkeys --seed 302 --out $$dir/subkeys; \
	$(PYTHON) dv/common/crypto_ref.py powers --seed 303 --out $$dir/powers; \
	$(TB_CRYPTO_OUT)/tb +phase=dump +dir=$$dir $(call cov_run,crypto_dump_both); \
	$(PYTHON) dv/common/crypto_ref.py cmac --in $$dir/tree_cases.txt --out $$dir/tree; \
	$(TB_CRYPTO_OUT)/tb +phase=check +count=$(TB_CRYPTO_COUNT) +dir=$$dir $(call cov_run,crypto_check_both)
