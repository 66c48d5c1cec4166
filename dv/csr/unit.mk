# ime_csr unit test, lint and elaboration for both shipped builds

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

CSR_OUT := $(BUILD)/csr
CSR_FILES := -f rtl/common.f -f rtl/ime_host.f
CSR_LINT_FILES := $(CSR_FILES) dv/csr/ime_csr_lint.sv
CSR_PROPS := dv/formal/ime_csr_props.sv dv/formal/bind_csr.sv
CSR_SOURCES := rtl/common.f rtl/ime_host.f $(shell cat rtl/common.f rtl/ime_host.f) \
               dv/csr/tb_ime_csr.sv $(CSR_PROPS)

# SYNCASYNCNET: assertions use the asynchronous reset in disable iff
CSR_TB_FLAGS := --binary $(COV_BUILD) --timing --assert -Wall -Wno-SYNCASYNCNET -j $(JOBS) \
                --x-assign unique --x-initial unique \
                -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += test-csr

.PHONY: test-csr lint-csr elab-csr

$(CSR_OUT)/Vtb: $(CSR_SOURCES)
	@mkdir -p $(CSR_OUT)
	$(VERILATOR) $(CSR_TB_FLAGS) $(CSR_FILES) dv/csr/tb_ime_csr.sv $(CSR_PROPS) --top-module tb_ime_csr \
	  -Mdir $(CSR_OUT) -o Vtb

test-csr: $(CSR_OUT)/Vtb
	$(CSR_OUT)/Vtb +verilator+seed+7 +verilator+rand+reset+2 $(call cov_run,csr_large)

lint-csr:
	$(call unit_lint,$(CSR_LINT_FILES),ime_csr_lint,-Wno-SYNCASYNCNET,$(SMALL_PARAM))

elab-csr:
	$(call unit_elab,$(CSR_LINT_FILES),ime_csr_lint,$(SMALL_PARAM))
