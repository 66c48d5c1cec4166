# ime_axi_slv unit test, lint and elaboration for both shipped builds

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

AXI_SLV_OUT := $(BUILD)/axi_slv
AXI_SLV_FILES := -f rtl/common.f -f rtl/ime_host.f
AXI_SLV_SOURCES := rtl/common.f rtl/ime_host.f $(shell cat rtl/common.f rtl/ime_host.f) \
                   dv/axi_slv/tb_ime_axi_slv.sv

# SYNCASYNCNET: assertions use the asynchronous reset in disable iff.
# One binary runs both builds. Its C++ takes far longer to compile than to run, so we
# unroll little and compile without optimization.
AXI_SLV_TB_FLAGS := --binary --timing --assert -Wall -Wno-SYNCASYNCNET -j $(JOBS) \
                    --x-assign unique --x-initial unique --unroll-count 4 --unroll-stmts 20 \
                    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += test-axi-slv

.PHONY: test-axi-slv lint-axi-slv elab-axi-slv

$(AXI_SLV_OUT)/Vtb: $(AXI_SLV_SOURCES)
	@mkdir -p $(AXI_SLV_OUT)
	$(VERILATOR) $(AXI_SLV_TB_FLAGS) $(AXI_SLV_FILES) dv/axi_slv/tb_ime_axi_slv.sv \
	  --top-module tb_ime_axi_slv -Mdir $(AXI_SLV_OUT) -o Vtb

test-axi-slv: $(AXI_SLV_OUT)/Vtb
	$(AXI_SLV_OUT)/Vtb +verilator+seed+7 +verilator+rand+reset+2

lint-axi-slv:
	@set -e; for define in IME_LINT_LARGE IME_LINT_SMALL; do \
	  echo "lint: verilator ime_axi_slv $$define"; \
	  $(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET -D$$define $(AXI_SLV_FILES) \
	    dv/axi_slv/ime_axi_slv_lint.sv --top-module ime_axi_slv_lint; \
	  echo "lint: slang ime_axi_slv $$define"; \
	  $(SLANG) -q -D$$define $(AXI_SLV_FILES) dv/axi_slv/ime_axi_slv_lint.sv --top ime_axi_slv_lint; \
	done

elab-axi-slv:
	@mkdir -p $(AXI_SLV_OUT)
	@set -e; for define in IME_LINT_LARGE IME_LINT_SMALL; do \
	  echo "elab: yosys ime_axi_slv $$define"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(AXI_SLV_OUT)/elab_$$define.log -p "read_slang -D$$define \
	    $(AXI_SLV_FILES) dv/axi_slv/ime_axi_slv_lint.sv --top ime_axi_slv_lint; \
	    hierarchy -check -top ime_axi_slv_lint; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert"; \
	done
