# ime_axi_slv unit test, lint and elaboration for both shipped builds

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

AXI_SLV_OUT := $(BUILD)/axi_slv
AXI_SLV_FILES := -f rtl/common.f -f rtl/ime_host.f
AXI_SLV_LINT_FILES := $(AXI_SLV_FILES) dv/axi_slv/ime_axi_slv_lint.sv
AXI_SLV_BENCH := dv/axi_slv/tb_ime_axi_slv.sv dv/formal/ime_axi_slv_props.sv \
                 dv/formal/bind_axi_slv.sv
AXI_SLV_SOURCES := rtl/common.f rtl/ime_host.f $(shell cat rtl/common.f rtl/ime_host.f) \
                   $(AXI_SLV_BENCH)

# SYNCASYNCNET: assertions use the asynchronous reset in disable iff.
# One binary runs both builds. Its C++ takes far longer to compile than to run, so we
# unroll little and compile without optimization.
AXI_SLV_TB_FLAGS := --binary $(COV_BUILD) --timing --assert -Wall -Wno-SYNCASYNCNET -j $(JOBS) \
                    --x-assign unique --x-initial unique --unroll-count 4 --unroll-stmts 20 \
                    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += test-axi-slv

.PHONY: test-axi-slv lint-axi-slv elab-axi-slv

$(AXI_SLV_OUT)/Vtb: $(AXI_SLV_SOURCES)
	@mkdir -p $(AXI_SLV_OUT)
	$(VERILATOR) $(AXI_SLV_TB_FLAGS) $(AXI_SLV_FILES) $(AXI_SLV_BENCH) \
	  --top-module tb_ime_axi_slv -Mdir $(AXI_SLV_OUT) -o Vtb

test-axi-slv: $(AXI_SLV_OUT)/Vtb
	$(AXI_SLV_OUT)/Vtb +verilator+seed+7 +verilator+rand+reset+2 $(call cov_run,axi_slv_both)

lint-axi-slv:
	$(call unit_lint,$(AXI_SLV_LINT_FILES),ime_axi_slv_lint,-Wno-SYNCASYNCNET,$(SMALL_DEFINE))

elab-axi-slv:
	$(call unit_elab,$(AXI_SLV_LINT_FILES),ime_axi_slv_lint,$(SMALL_DEFINE))
