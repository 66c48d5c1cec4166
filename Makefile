# Esbjerg-IME build and check targets

SHELL      := /bin/bash
BUILD      ?= build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3
JOBS       ?= $(shell nproc)
BUILDS     := large small

export TMPDIR := /tmp

# Bench builds go through ccache where it is installed, in a cache of the build folder.
# A mutant's copy then recompiles only the C++ files that its change touches, and the
# benches share the Verilator runtime's objects.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

# Landed units and the file lists that carry them
UNIT_LISTS := rtl/common.f rtl/ime_aes.f rtl/ime_ghash.f rtl/ime_line_dp.f rtl/ime_tree.f \
              rtl/ime_meta.f rtl/ime_host.f rtl/ime_recover.f rtl/ime_reenc.f
UNIT_LINTS := lint-tree lint-aes elab-aes lint-ghash lint-line-dp lint-mem-mst elab-mem-mst \
              lint-ctr-cache elab-ctr-cache lint-root elab-root lint-axi-slv elab-axi-slv \
              lint-csr elab-csr lint-recover elab-recover lint-reenc lint-clk-gate
# Surviving rows pass only through the proofs named in dv/mutants/proofs.tsv
MUTANT_UNITS := ime_aes ime_ghash ime_line_dp ime_ctr_cache ime_tree_lvl ime_pverify ime_root \
                ime_mem_mst ime_axi_slv ime_csr ime_recover ime_reenc
TOP_LIST   := $(BUILD)/ime.f

# Verilator warnings waived for the whole design
#   SYNCASYNCNET: assertions use the asynchronous reset in disable iff
#   PINCONNECTEMPTY: outputs left open on purpose are connected as ()
LINT_WAIVE := -Wno-SYNCASYNCNET -Wno-PINCONNECTEMPTY
# Every bench build counts line and branch coverage unless COVERAGE=0, and each run writes
# its own file into $(COV_DIR). make mutants builds without it.
COVERAGE   ?= 1
COV_DIR    := $(abspath $(BUILD))/cov
COV_BUILD  := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/coverage/exclusions.vlt)
cov_run     = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_DIR)/$(1).dat)
# A bench run alone, outside make test, needs the folder too
$(if $(filter 1,$(COVERAGE)),$(shell mkdir -p $(COV_DIR)))

VERILATOR_TB_FLAGS := --binary $(COV_BUILD) --timing --assert -Wall $(LINT_WAIVE) -Wno-fatal -j $(JOBS) \
                      --x-assign unique --x-initial unique

TESTS       :=

include $(sort $(wildcard dv/*/unit.mk))
include $(wildcard model/model.mk)

# Known misses of the top-level cases as case:check, one named check each, and each with
# its line in the known issues list. The bench prints a listed check that fails as a MISS
# line. Any other check of the case still fails the run, and so does a listed miss that is
# not reported. The two drain cases do not reach their load, and random writes on the large
# build miss their rate.
TOP_KNOWN_COMMON := top_drain_full_credits:drain_load top_shutdown_pf_worst:drain_load
TOP_KNOWN_small  := $(TOP_KNOWN_COMMON)
TOP_KNOWN_large  := $(TOP_KNOWN_COMMON) top_perf_random_write:write_rate
TOP_CASES        := $(shell sed -n '/string all\[\$$\] = /,/};/p' dv/tb/ime_tb_tests.svh | \
                      grep -o 'top_[a-z0-9_]*')
# The worst-case drain is specified for the large build
TOP_LARGE_ONLY   := top_drain_worst_large
# Random cases that run again at these seeds beside the main seed, as case@seed
TOP_SEEDS        := 2 6
TOP_SEED_CASES   := top_registers top_smoke top_burst_types top_partial_narrow top_many_ids \
                    top_backpressure top_same_line top_same_block top_reset_first_cycle \
                    top_stress_mixed
comma := ,
empty :=
space := $(empty) $(empty)
top_seeded      = $(foreach seed,$(TOP_SEEDS),$(addsuffix @$(seed),$(TOP_SEED_CASES)))
top_cases       = $(subst $(space),$(comma),$(strip $(filter-out \
                    $(if $(filter small,$(1)),$(TOP_LARGE_ONLY)),$(TOP_CASES)) \
                    $(call top_seeded,$(1))))
top_known_misses = $(subst $(space),$(comma),$(strip $(TOP_KNOWN_$(1))))
include $(wildcard syn/syn.mk)
include $(wildcard syn/pnr.mk)

.PHONY: all lint doc test elab coverage model mutants mutants-draw clean
all: lint test elab coverage

$(TOP_LIST): $(UNIT_LISTS) rtl/top.f
	@mkdir -p $(BUILD)
	cat $(UNIT_LISTS) rtl/top.f > $@

# Lint and elaboration runs are independent, so they run LINT_JOBS at a time, the longest
# first. Each one's output is printed whole when it ends, and a failure fails the target
# after the others have run.
LINT_JOBS ?= $(JOBS)
LINT_MAKE := $(MAKE) --no-print-directory --keep-going --output-sync=target -j$(LINT_JOBS)
LINT_TOPS := $(foreach b,$(BUILDS),lint-verilator-$(b)) $(foreach b,$(BUILDS),lint-slang-$(b))
ELAB_TOPS := $(foreach b,$(BUILDS),elab-$(b))
.PHONY: $(LINT_TOPS) $(ELAB_TOPS)

# Lint each shipped build with Verilator and slang, and every landed unit on its own
lint: $(TOP_LIST) doc
	@$(LINT_MAKE) $(LINT_TOPS) $(UNIT_LINTS)

$(BUILDS:%=lint-verilator-%): lint-verilator-%: $(TOP_LIST)
	@echo "lint: verilator ime_top_$*"
	@$(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -f $(TOP_LIST) --top-module ime_top_$*

$(BUILDS:%=lint-slang-%): lint-slang-%: $(TOP_LIST)
	@echo "lint: slang ime_top_$*"
	@$(SLANG) -q -f $(TOP_LIST) --top ime_top_$*

# Options that pick each shipped build in a unit's lint top
SMALL_PARAM  := -GSmall=0 -GSmall=1
SMALL_DEFINE := -DIME_LINT_LARGE -DIME_LINT_SMALL

# Lint of a unit's top with Verilator -Wall and slang, and its elaboration with Yosys. Both
# run once for every option in the last argument (-GSmall=1 or -DIME_LINT_SMALL, say), which
# picks a build and which all three tools take. The first two arguments are the files with
# the top and the top's name, and unit_lint takes the Verilator waivers third.
define unit_lint
	$(if $(strip $(4)),,$(error unit_lint: no build given for $(2)))
	@set -e; for build in $(4); do \
	  echo "lint: verilator $(2) $$build"; \
	  $(VERILATOR) --lint-only -Wall $(3) $$build $(1) --top-module $(2); \
	  echo "lint: slang $(2) $$build"; \
	  $(SLANG) -q $$build $(1) --top $(2); \
	done
endef

# Latches and set-reset cells of the elaborated design. The latch of the clock gate wrapper's
# simulation form is the one exception, picked by its source file, because the read flattens
# the wrapper into its parent.
ELAB_LATCHES := t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr %u %u %u a:src=*/ime_clk_gate.sv:* %d

define unit_elab
	$(if $(strip $(3)),,$(error unit_elab: no build given for $(2)))
	@mkdir -p $(BUILD)/elab
	@set -e; for build in $(3); do \
	  echo "elab: yosys $(2) $$build"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$(2)$$build.log -p "read_slang $$build $(1) --top $(2); \
	    hierarchy -check -top $(2); proc; flatten; opt_clean; \
	    select -assert-none $(ELAB_LATCHES); check -assert"; \
	done
endef

# Every document parses without a warning
doc:
	@set -e; for f in doc/*.rst; do \
	  echo "doc: $$f"; $(PYTHON) -m docutils --halt=warning $$f /dev/null; \
	done

# Elaborate with Yosys, no latch, loop, undriven or multiply driven net
elab: $(TOP_LIST)
	@$(LINT_MAKE) $(ELAB_TOPS)

$(ELAB_TOPS): elab-%: $(TOP_LIST)
	@echo "elab: yosys ime_top_$*"
	@$(YOSYS) -q -l $(BUILD)/elab_$*.log -p "read_slang -f $(TOP_LIST) --top ime_top_$*; \
	  hierarchy -check -top ime_top_$*; proc; flatten; opt_clean; \
	  select -assert-none $(ELAB_LATCHES); \
	  check -assert"

# The top-level cases of a build run as parallel processes of its one bench binary, the
# slow ones (TOP_SLOW) first. Every case must pass, and the known misses are listed after
# the results.
TOP_PROCESSES ?= 3
TOP_SLOW := top_perf_random_write top_perf_random_write_16mib top_perf_random_write_uniform \
            top_same_line_long top_pf_during_recovery top_pf_cut_recover \
            top_persist_reorder_n1 top_perf_seq_read \
            $(foreach part,0 1 2 3,top_sweep_cut_drain_part$(part)) \
            $(foreach n,8 4 1,$(foreach part,0 1 2 3,top_sweep_pf_traffic_n$(n)_part$(part)))
TESTS := top-large top-small $(filter-out test-top-small test-top-large,$(TESTS))

# The targets start slowest first (wall times of make test), so a long one does not
# start last and hold the run. make mutants spreads its rows in the same order.
TEST_SLOW := top-large top-small test-tree-large test-ctr-cache test-recover test-aes \
             test-reenc test-axi-slv test-ghash test-line-dp test-tree
TESTS := $(filter $(TESTS),$(TEST_SLOW)) $(filter-out $(TEST_SLOW),$(TESTS))
.PHONY: top-small top-large
top-small top-large: top-%: $(TB_TOP_OUT)/%/tb
	@TOP_FIRST="$(TOP_SLOW)" TOP_COVERAGE="$(if $(filter 1,$(COVERAGE)),$(COV_DIR)/top_$*)" \
	  dv/tb/run_top.sh $< $(TB_TOP_OUT)/$*/cases $(TOP_PROCESSES) \
	  "$(call top_cases,$*)" "$(call top_known_misses,$*)" $(TB_TOP_PLUSARGS)

# Unit and top-level tests run side by side, and each target's wall time is printed, with
# the known misses of top-small and top-large
TEST_JOBS ?= 4
test:
	@rm -rf $(BUILD)/logs $(COV_DIR); mkdir -p $(BUILD)/logs $(COV_DIR); date +%s > $(BUILD)/logs/start
	@printf '%s\n' $(TESTS) | xargs -P $(TEST_JOBS) -I{} sh -c \
	  'start=$$(date +%s); $(MAKE) --no-print-directory {} > $(BUILD)/logs/{}.log 2>&1; \
	   echo $$? > $(BUILD)/logs/{}.rc; echo $$(( $$(date +%s) - start )) > $(BUILD)/logs/{}.time'
	@pass=0; fail=0; failed=""; \
	for t in $(TESTS); do \
	  rc=$$(cat $(BUILD)/logs/$$t.rc 2>/dev/null || echo missing); \
	  echo "test: $$t ($$(cat $(BUILD)/logs/$$t.time 2>/dev/null || echo '?') s)"; \
	  if [ "$$rc" = 0 ]; then \
	    pass=$$((pass+1)); \
	    grep -E "passed, [0-9]+ failed|known failures|MEASURED|^known misses|^  (PASS|FAIL|MISS) |^wall time" \
	      $(BUILD)/logs/$$t.log | sed 's/^/  /'; \
	  else \
	    fail=$$((fail+1)); failed="$$failed $$t"; tail -n 30 $(BUILD)/logs/$$t.log; \
	  fi; \
	done; \
	[ -z "$$failed" ] || echo "failed:$$failed"; \
	echo "wall time of make test: $$(( $$(date +%s) - $$(cat $(BUILD)/logs/start) )) s"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]

# Line and branch coverage of rtl/ on each build from the files of the last make test, which
# runs first when there are none. A miss named in COVERAGE_KNOWN (build-lines or
# build-branches) is listed in doc/known_issues.rst and reported without failing the target.
# Unhit cover points of the top-level bench must be listed in dv/coverage/unhit_cover.tsv.
COVERAGE_TARGET := 90
COVERAGE_KNOWN  :=
coverage:
	@test "$(COVERAGE)" = 1 || { echo "coverage: COVERAGE=0 builds count nothing"; exit 1; }
	@ls $(COV_DIR)/top_*.dat > /dev/null 2>&1 || $(MAKE) --no-print-directory test
	@scripts/coverage.sh $(COV_DIR) $(TB_TOP_OUT) $(COVERAGE_TARGET) "$(COVERAGE_KNOWN)" \
	  dv/coverage/unhit_cover.tsv

# Mutants of landed units, drawn once into dv/mutants/table.tsv. Their benches are built
# without coverage.
MUTANT_JOBS ?=
mutants: export COVERAGE := 0
mutants:
	$(PYTHON) scripts/mutants.py run --units "$(MUTANT_UNITS)" --build $(BUILD)/mutants \
	  --test-order "$(TEST_SLOW)" \
	  $(if $(MUTANT_JOBS),--workers $(MUTANT_JOBS))

mutants-draw:
	$(PYTHON) scripts/mutants.py draw --units "$(MUTANT_UNITS)"

clean:
	rm -rf $(BUILD)
