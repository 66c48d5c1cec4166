# ime_csr unit test, lint and elaboration for both shipped builds

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

CSR_OUT := $(BUILD)/csr
CSR_FILES := -f rtl/common.f -f rtl/ime_host.f
CSR_SOURCES := rtl/common.f rtl/ime_host.f $(shell cat rtl/common.f rtl/ime_host.f) \
               dv/csr/tb_ime_csr.sv

# SYNCASYNCNET: assertions use the asynchronous reset in disable iff
CSR_TB_FLAGS := --binary --timing --assert -Wall -Wno-SYNCASYNCNET -j $(JOBS) \
                --x-assign unique --x-initial unique \
                -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TESTS += test-csr

.PHONY: test-csr lint-csr elab-csr

$(CSR_OUT)/Vtb: $(CSR_SOURCES)
	@mkdir -p $(CSR_OUT)
	$(VERILATOR) $(CSR_TB_FLAGS) $(CSR_FILES) dv/csr/tb_ime_csr.sv --top-module tb_ime_csr \
	  -Mdir $(CSR_OUT) -o Vtb

test-csr: $(CSR_OUT)/Vtb
	$(CSR_OUT)/Vtb +verilator+seed+7 +verilator+rand+reset+2

lint-csr:
	@set -e; for small in 0 1; do \
	  echo "lint: verilator ime_csr Small=$$small"; \
	  $(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET $(CSR_FILES) dv/csr/ime_csr_lint.sv \
	    --top-module ime_csr_lint -GSmall=$$small; \
	  echo "lint: slang ime_csr Small=$$small"; \
	  $(SLANG) -q $(CSR_FILES) dv/csr/ime_csr_lint.sv --top ime_csr_lint -G Small=$$small; \
	done

elab-csr:
	@mkdir -p $(CSR_OUT)
	@set -e; for small in 0 1; do \
	  echo "elab: yosys ime_csr Small=$$small"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(CSR_OUT)/elab_$$small.log -p "read_slang $(CSR_FILES) \
	    dv/csr/ime_csr_lint.sv --top ime_csr_lint -G Small=$$small; \
	    hierarchy -check -top ime_csr_lint; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert"; \
	done
