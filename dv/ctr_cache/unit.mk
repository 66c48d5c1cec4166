# ime_ctr_cache unit test, lint and elaboration for both shipped builds

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

CTR_CACHE_OUT := $(BUILD)/ctr_cache
CTR_CACHE_RTL := rtl/common.f rtl/ime_meta.f
CTR_CACHE_BENCH := dv/common/ime_mem_model.sv dv/ctr_cache/tb_ime_ctr_cache.sv \
                   dv/formal/ime_ctr_cache_props.sv dv/formal/bind_ctr_cache.sv
CTR_CACHE_SOURCES := $(shell cat $(CTR_CACHE_RTL)) $(CTR_CACHE_RTL) $(CTR_CACHE_BENCH) \
                     dv/common/ime_bench_tests.svh
CTR_CACHE_LINT_FILES := -f rtl/common.f -f rtl/ime_meta.f syn/wrappers/ime_ctr_cache_syn.sv

# SYNCASYNCNET: assertions use the asynchronous reset in disable iff
CTR_CACHE_WAIVE := -Wno-SYNCASYNCNET

# The bench runs some fifty thousand cycles, so the C++ is compiled without optimization
CTR_CACHE_TB_FLAGS := --binary $(COV_BUILD) --timing --assert -Wall $(CTR_CACHE_WAIVE) -Wno-fatal \
                      --timescale 1ns/1ps -j $(JOBS) --x-assign unique --x-initial unique \
                      -Idv/common -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += test-ctr-cache

.PHONY: test-ctr-cache lint-ctr-cache elab-ctr-cache

$(CTR_CACHE_OUT)/%/Vtb: $(CTR_CACHE_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(CTR_CACHE_TB_FLAGS) $(if $(filter small,$*),-DSMALL) -f rtl/common.f \
	  -f rtl/ime_meta.f $(CTR_CACHE_BENCH) --top-module tb_ime_ctr_cache -Mdir $(@D) -o Vtb

test-ctr-cache: $(CTR_CACHE_OUT)/large/Vtb $(CTR_CACHE_OUT)/small/Vtb
	$(CTR_CACHE_OUT)/large/Vtb +verilator+seed+7 +verilator+rand+reset+2 \
	  $(call cov_run,ctr_cache_large)
	$(CTR_CACHE_OUT)/small/Vtb +verilator+seed+7 +verilator+rand+reset+2 \
	  $(call cov_run,ctr_cache_small)

lint-ctr-cache:
	$(call unit_lint,$(CTR_CACHE_LINT_FILES),ime_ctr_cache_syn,$(CTR_CACHE_WAIVE),$(SMALL_PARAM))

elab-ctr-cache:
	$(call unit_elab,$(CTR_CACHE_LINT_FILES),ime_ctr_cache_syn,$(SMALL_PARAM))

# Mutant rows 16 and 17 proved equivalent to the shipped RTL with eqy. The row is applied to
# a copy of its file, and each proof runs from reset with abc pdr, so it is unbounded. The
# three proofs run side by side and each prints its result when all are done.
CTR_CACHE_EQY := $(abspath $(CTR_CACHE_OUT))/eqy

.PHONY: eqy-ctr-cache
eqy-ctr-cache:
	@set -e; mkdir -p $(CTR_CACHE_EQY); \
	prove() { \
	  id=$$1; proof=$$2; params=$$3; work=$(CTR_CACHE_EQY)/m$$id$$4; \
	  rm -rf $$work; mkdir -p $$work; \
	  row=$$(awk -F'\t' -v id=$$id '$$1 == id' dv/mutants/table.tsv); \
	  file=$$(echo "$$row" | cut -f3); line=$$(echo "$$row" | cut -f4); \
	  old=$$(echo "$$row" | cut -f6); new=$$(echo "$$row" | cut -f7); \
	  awk -v n="$$line" -v old="$$old" -v new="$$new" 'NR == n { t = $$0; \
	    sub(/^[ \t]+/, "", t); sub(/[ \t]+$$/, "", t); \
	    if (t != old) { print "row " n " does not match its line" > "/dev/stderr"; exit 1 } \
	    match($$0, /^[ \t]*/); print substr($$0, 1, RLENGTH) new; next } { print }' \
	    $$file > $$work/$$(basename $$file); \
	  sed -e "s#@ROOT@#$(CURDIR)#g" -e "s#@GATE@#$$work/$$(basename $$file)#g" \
	    -e "s#@PARAMS@#$$params#g" dv/ctr_cache/eqy/$$proof.eqy > $$work/m$$id.eqy; \
	  echo "eqy: mutant $$id ($$proof $$params)"; \
	  (cd $$work && eqy -f -d work m$$id.eqy > eqy.log 2>&1) || true; \
	  if grep -q "DONE (PASS" $$work/eqy.log; then echo "  equivalent"; \
	  else tail -n 20 $$work/eqy.log; echo "  not proved"; exit 1; fi; \
	}; \
	prove 16 sweep "-G Lines=2048 -G Ways=8" _large > $(CTR_CACHE_EQY)/m16_large.out 2>&1 & \
	large=$$!; \
	prove 16 sweep "-G Lines=256 -G Ways=4" _small > $(CTR_CACHE_EQY)/m16_small.out 2>&1 & \
	small=$$!; \
	prove 17 overflow "" "" > $(CTR_CACHE_EQY)/m17.out 2>&1 & \
	overflow=$$!; \
	fail=0; \
	wait $$large || fail=1; cat $(CTR_CACHE_EQY)/m16_large.out; \
	wait $$small || fail=1; cat $(CTR_CACHE_EQY)/m16_small.out; \
	wait $$overflow || fail=1; cat $(CTR_CACHE_EQY)/m17.out; \
	exit $$fail
