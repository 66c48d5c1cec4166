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

# Landed units and the file lists that carry them
UNIT_LISTS := rtl/common.f rtl/ime_aes.f rtl/ime_ghash.f rtl/ime_line_dp.f rtl/ime_tree.f \
              rtl/ime_meta.f rtl/ime_host.f
UNIT_LINTS := lint-aes elab-aes lint-ghash lint-line-dp lint-tree lint-mem-mst elab-mem-mst \
              lint-ctr-cache elab-ctr-cache lint-root elab-root lint-axi-slv elab-axi-slv \
              lint-csr elab-csr
MUTANT_UNITS := ime_aes ime_ghash ime_line_dp ime_tree_lvl ime_pverify ime_ctr_cache \
                ime_mem_mst ime_root ime_axi_slv ime_csr
TOP_LIST   := $(BUILD)/ime.f

# Verilator warnings waived for the whole design
#   SYNCASYNCNET: assertions use the asynchronous reset in disable iff
#   PINCONNECTEMPTY: outputs left open on purpose are connected as ()
LINT_WAIVE := -Wno-SYNCASYNCNET -Wno-PINCONNECTEMPTY
VERILATOR_TB_FLAGS := --binary --timing --assert -Wall $(LINT_WAIVE) -Wno-fatal -j $(JOBS) \
                      --x-assign unique --x-initial unique

TESTS       :=
KNOWN_FAIL  :=

include $(sort $(wildcard dv/*/unit.mk))
include $(wildcard model/model.mk)
include $(wildcard syn/syn.mk)

.PHONY: all lint doc test elab model mutants mutants-draw clean
all: lint test elab

$(TOP_LIST): $(UNIT_LISTS) rtl/top.f
	@mkdir -p $(BUILD)
	cat $(UNIT_LISTS) rtl/top.f > $@

# Lint each shipped build with Verilator and slang, and every landed unit on its own
lint: $(TOP_LIST) doc
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator ime_top_$$b"; \
	  $(VERILATOR) --lint-only -Wall $(LINT_WAIVE) -f $(TOP_LIST) --top-module ime_top_$$b; \
	  echo "lint: slang ime_top_$$b"; \
	  $(SLANG) -q -f $(TOP_LIST) --top ime_top_$$b; \
	done
	@$(MAKE) --no-print-directory $(UNIT_LINTS)

# Every document parses without a warning
doc:
	@set -e; for f in doc/*.rst; do \
	  echo "doc: $$f"; $(PYTHON) -m docutils --halt=warning $$f /dev/null; \
	done

# Elaborate with Yosys, no latch, loop, undriven or multiply driven net
elab: $(TOP_LIST)
	@set -e; for b in $(BUILDS); do \
	  echo "elab: yosys ime_top_$$b"; \
	  $(YOSYS) -q -l $(BUILD)/elab_$$b.log -p "read_slang -f $(TOP_LIST) --top ime_top_$$b; \
	    hierarchy -check -top ime_top_$$b; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert" ; \
	done

# Unit and top-level tests run side by side, a known failure is reported and does not
# fail the run
TEST_JOBS ?= 4
test:
	@rm -rf $(BUILD)/logs; mkdir -p $(BUILD)/logs
	@printf '%s\n' $(TESTS) | xargs -P $(TEST_JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory {} > $(BUILD)/logs/{}.log 2>&1; echo $$? > $(BUILD)/logs/{}.rc'
	@pass=0; fail=0; known=0; failed=""; \
	for t in $(TESTS); do \
	  rc=$$(cat $(BUILD)/logs/$$t.rc 2>/dev/null || echo missing); \
	  echo "test: $$t"; \
	  if [ "$$rc" = 0 ]; then \
	    pass=$$((pass+1)); grep -E "passed, [0-9]+ failed|MEASURED" $(BUILD)/logs/$$t.log | sed 's/^/  /'; \
	  elif echo " $(KNOWN_FAIL) " | grep -q " $$t "; then \
	    known=$$((known+1)); echo "  known failure, see doc/known_issues.rst"; \
	  else \
	    fail=$$((fail+1)); failed="$$failed $$t"; tail -n 30 $(BUILD)/logs/$$t.log; \
	  fi; \
	done; \
	echo "known failures: $$known"; \
	[ -z "$$failed" ] || echo "failed:$$failed"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$((pass+known)) -gt 0 ]

# Mutants of landed units, drawn once into dv/mutants/table.tsv
mutants:
	$(PYTHON) scripts/mutants.py run --units "$(MUTANT_UNITS)" --build $(BUILD)/mutants

mutants-draw:
	$(PYTHON) scripts/mutants.py draw --units "$(MUTANT_UNITS)"

clean:
	rm -rf $(BUILD)
