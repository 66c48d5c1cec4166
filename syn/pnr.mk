# ASAP7 layout in the stock OpenROAD flow, unit by unit

# A whole build is far past the 40,000 cells that route in reasonable time and memory here,
# so layout runs one unit at a time, each from the same config.mk and constraint.sdc as
# synthesis. PNR_UNITS lists the units of make pnr as BLOCK:CFG pairs.
PNR_BUILD := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_UNITS ?= ime_root:small
# A unit's ports are buses of hundreds of bits, so a die sized for its cells alone packs its
# pins densely on the edge. The core utilization is therefore lower than a whole chip's.
PNR_UTILIZATION ?= 25
PNR_SECTIONS := "cells" "setup WC" "setup BC" "hold WC" "hold BC" "recovery WC" "removal BC" \
                "routing" "clock latency" "worst setup path WC" "worst hold path BC"

# $(1) run name, $(2) top module, $(3) sources, $(4) top parameters
define pnr_run
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "pnr: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	@rm -rf $(PNR_BUILD)/$(1)
	@mkdir -p $(PNR_BUILD)/$(1)
	@echo "pnr: $(1), log in $(PNR_BUILD)/$(1)/flow.log"
	@start=$$(date +%s); \
	$(SYN_FLOW) NUM_CORES=$(PNR_CORES) IME_LAYOUT=1 CORE_UTILIZATION=$(PNR_UTILIZATION) \
	  WORK_HOME=$(abspath $(PNR_BUILD)/$(1)/orfs) \
	  SYN_NAME=$(1) SYN_TOP=$(2) SYN_FILES="$(3)" SYN_PARAMS="$(4)" SYN_HIERARCHY=0 \
	  finish > $(PNR_BUILD)/$(1)/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_BUILD)/$(1)/flow.log; echo "pnr: $(1) flow did not finish"; exit 1; }; \
	echo "$$(( $$(date +%s) - start ))" > $(PNR_BUILD)/$(1)/seconds.txt
	@test -f $(PNR_BUILD)/$(1)/orfs/results/asap7/$(1)/base/6_final.odb || \
	  { echo "pnr: $(1) has no 6_final.odb"; exit 1; }
	@$(SYN_FLOW) NUM_CORES=$(PNR_CORES) IME_LAYOUT=1 WORK_HOME=$(abspath $(PNR_BUILD)/$(1)/orfs) \
	  SYN_NAME=$(1) SYN_TOP=$(2) SYN_FILES="$(3)" SYN_PARAMS="$(4)" SYN_HIERARCHY=0 \
	  PNR_REPORT_DIR=$(abspath $(PNR_BUILD)/$(1)) RUN_SCRIPT=$(abspath syn/pnr_report.tcl) \
	  RUN_LOG_NAME_STEM=pnr_report run > $(PNR_BUILD)/$(1)/report.log 2>&1 || \
	  { tail -n 30 $(PNR_BUILD)/$(1)/report.log; echo "pnr: $(1) failed in its report"; exit 1; }
	@for s in $(PNR_SECTIONS); do \
	  grep -qx "== $$s" $(PNR_BUILD)/$(1)/layout.rpt || \
	    { echo "pnr: $(1) report lacks section '$$s'"; exit 1; }; \
	done
	@$(PYTHON) syn/pnr_check.py $(1) $(PNR_BUILD)/$(1)
endef

.PHONY: pnr pnr-block

pnr-block:
	@test -n "$(BLOCK)" && test -n "$(SYN_LIST_$(BLOCK))" || \
	  { echo "pnr-block: BLOCK must be one of $(patsubst SYN_LIST_%,%,$(filter SYN_LIST_%,$(.VARIABLES)))"; exit 1; }
	@test "$(CFG)" = large || test "$(CFG)" = small || \
	  { echo "pnr-block: CFG must be large or small"; exit 1; }
	$(call pnr_run,$(BLOCK)_$(CFG)$(SYN_NAME_$(BLOCK)),$(BLOCK)_syn,$(call syn_sources,rtl/common.f $(SYN_LIST_$(BLOCK))) \
	  $(abspath syn/wrappers/$(BLOCK)_syn.sv),Small $(if $(filter small,$(CFG)),1,0) $(SYN_PARAMS_$(BLOCK)))

# Every listed unit, one after the other, then one summary. A unit that fails stops the run.
pnr:
	@rm -f $(PNR_BUILD)/summary.txt
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-block BLOCK=$${unit%%:*} CFG=$${unit##*:} || exit 1; \
	done
	@echo "pnr: summary in $(PNR_BUILD)/summary.txt"
	@cat $(PNR_BUILD)/summary.txt
