# ime_root unit test, lint and elaboration for both shipped builds

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

ROOT_OUT := $(BUILD)/root
ROOT_RTL := rtl/common.f rtl/ime_meta.f
ROOT_PROPS := dv/formal/ime_root_props.sv dv/formal/bind_root.sv
ROOT_SOURCES := $(shell cat $(ROOT_RTL)) $(ROOT_RTL) dv/root/tb_ime_root.sv \
                dv/common/ime_bench_tests.svh $(ROOT_PROPS)
ROOT_LINT_FILES := -f rtl/common.f -f rtl/ime_meta.f syn/wrappers/ime_root_syn.sv

# SYNCASYNCNET: assertions use the asynchronous reset in disable iff
ROOT_WAIVE := -Wno-SYNCASYNCNET

# The bench runs a few ten thousand cycles, so the C++ is compiled without optimization
ROOT_TB_FLAGS := --binary $(COV_BUILD) --timing --assert -Wall $(ROOT_WAIVE) -Wno-fatal \
                 --timescale 1ns/1ps -j $(JOBS) --x-assign unique --x-initial unique \
                 -Idv/common -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += test-root

.PHONY: test-root lint-root elab-root

$(ROOT_OUT)/%/Vtb: $(ROOT_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(ROOT_TB_FLAGS) $(if $(filter small,$*),-DSMALL) -f rtl/common.f \
	  -f rtl/ime_meta.f dv/root/tb_ime_root.sv $(ROOT_PROPS) --top-module tb_ime_root -Mdir $(@D) \
	  -o Vtb

test-root: $(ROOT_OUT)/large/Vtb $(ROOT_OUT)/small/Vtb
	$(ROOT_OUT)/large/Vtb +verilator+seed+7 +verilator+rand+reset+2 \
	  $(call cov_run,root_large)
	$(ROOT_OUT)/small/Vtb +verilator+seed+7 +verilator+rand+reset+2 \
	  $(call cov_run,root_small)

lint-root:
	$(call unit_lint,$(ROOT_LINT_FILES),ime_root_syn,$(ROOT_WAIVE),$(SMALL_PARAM))

elab-root:
	$(call unit_elab,$(ROOT_LINT_FILES),ime_root_syn,$(SMALL_PARAM))

# Mutant row 21 runs the root buffer's ring the other way round. Entries then sit in other
# slots but every access goes through the same index function, so the outputs cannot
# differ. eqy proves it for both builds.
.PHONY: eqy-root-ring
eqy-root-ring:
	$(PYTHON) scripts/mutant_eqy.py --row 21 --config dv/mutants/ring_21.eqy --param SMALL=1,0 \
	  --jobs $(JOBS) --build $(BUILD)/eqy
