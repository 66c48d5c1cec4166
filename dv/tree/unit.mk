# ime_tree_lvl and ime_pverify together, formal-size and small builds in test-tree, each also
# with every tag array in RAMs, and the large build in test-tree-large

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERILATOR_TB_FLAGS ?= --binary --timing --assert -Wall -Wno-SYNCASYNCNET -Wno-fatal

TREE_BUILD   := $(BUILD)/tree
TREE_FILES   := -f rtl/common.f -f rtl/ime_tree.f
TREE_LINT_FILES := $(TREE_FILES) dv/tree/ime_tree_lint.sv
TREE_BENCH   := dv/tree/tb_tree_pkg.sv dv/tree/tb_tree.sv dv/formal/ime_tree_lvl_props.sv \
                dv/formal/ime_tree_lvl_buf_props.sv dv/formal/ime_pverify_props.sv \
                dv/formal/bind_tree.sv dv/formal/bind_tree_buf.sv \
                dv/formal/bind_pverify.sv
TREE_CONFIGS ?= formal small formal_ram small_ram
TREE_SEEDS   ?= 1 2 3
# Cases of the large configuration that fail today, each with its line in the known issues
# list. A listed case whose own checks fail is reported as a known failure. It fails the
# target when it passes, stalls or does not run, until its entry is removed.
TREE_KNOWN_large :=

# The large build has nine level variants and the longest C++ build. Without optimization
# it built in 12 minutes where -O1 took 25 on the same loaded machine, at the cost of a
# slower run. The formal and small builds keep the default.
TREE_LARGE_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

TESTS += test-tree test-tree-large

.PHONY: test-tree test-tree-large lint-tree

# Build and run one configuration per word of $(1). The builds run side by side and then
# every seed of every build, each into its own log, which is printed when all have ended.
define tree_bench
	@mkdir -p $(TREE_BUILD)
	@set -e; for c in $(1); do \
	  case $$c in formal) d= ;; small) d=-DTB_SMALL ;; large) d=-DTB_LARGE ;; \
	    formal_ram) d=-DTB_TAG_RAM ;; small_ram) d="-DTB_SMALL -DTB_TAG_RAM" ;; esac; \
	  if [ $$c = large ]; then set -- -MAKEFLAGS "$(TREE_LARGE_OPT)"; else set --; fi; \
	  echo "test-tree: build $$c"; \
	  rm -f $(TREE_BUILD)/build_$$c.rc $(TREE_BUILD)/run_$${c}_*.rc; \
	  if $(VERILATOR) $(VERILATOR_TB_FLAGS) $$d "$$@" $(TREE_FILES) $(TREE_BENCH) \
	      --top-module tb_tree -Mdir $(TREE_BUILD)/$$c -o tb > $(TREE_BUILD)/build_$$c.log 2>&1; \
	  then echo 0; else echo $$?; fi > $(TREE_BUILD)/build_$$c.rc & \
	done; \
	wait; \
	for c in $(1); do \
	  [ "$$(cat $(TREE_BUILD)/build_$$c.rc 2>/dev/null)" = 0 ] || \
	    { tail -n 40 $(TREE_BUILD)/build_$$c.log; exit 1; }; \
	done; \
	for c in $(1); do \
	  for s in $(TREE_SEEDS); do \
	    known=; [ $$c = large ] && known="+known=$(subst $(space),$(comma),$(strip $(TREE_KNOWN_large)))"; \
	    if $(TREE_BUILD)/$$c/tb +seed=$$s +verilator+rand+reset+2 +verilator+seed+$$s $$known \
	        $(call cov_run,tree_$${c}_$$s) \
	        > $(TREE_BUILD)/run_$${c}_$$s.log 2>&1; \
	    then echo 0; else echo $$?; fi > $(TREE_BUILD)/run_$${c}_$$s.rc & \
	  done; \
	done; \
	wait; \
	fail=0; \
	for c in $(1); do \
	  for s in $(TREE_SEEDS); do \
	    echo "test-tree: run $$c seed $$s"; \
	    cat $(TREE_BUILD)/run_$${c}_$$s.log; \
	    [ "$$(cat $(TREE_BUILD)/run_$${c}_$$s.rc 2>/dev/null)" = 0 ] || fail=1; \
	  done; \
	done; \
	exit $$fail
endef

test-tree:
	$(call tree_bench,$(TREE_CONFIGS))

test-tree-large:
	$(call tree_bench,large)

# Every level of each build with ime_pverify: Verilator, slang, and Yosys elaboration. The
# three builds are separate targets, so a parallel lint runs them side by side.
TREE_LINTS := lint-tree-2 lint-tree-1 lint-tree-0
.PHONY: $(TREE_LINTS)
lint-tree: $(TREE_LINTS)

$(TREE_LINTS): lint-tree-%:
	$(call unit_lint,$(TREE_LINT_FILES),ime_tree_lint,-Wno-SYNCASYNCNET,-GBuild=$*)
	$(call unit_elab,$(TREE_LINT_FILES),ime_tree_lint,-GBuild=$*)
