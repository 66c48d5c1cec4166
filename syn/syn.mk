# ASAP7 synthesis and timing in the stock OpenROAD flow

# Each run goes to $(BUILD)/syn/<name>. A whole build, ime_top_small or ime_top_large, always
# keeps its module hierarchy and is synthesized unit by unit, SYN_JOBS units at a time. A
# unit runs as <BLOCK>_<CFG>, with _hier when SYN_HIERARCHY=1 keeps its hierarchy too.

SYN_BUILD   := $(BUILD)/syn
SYN_CORES   ?= 4
SYN_JOBS    ?= 4
SYN_HIERARCHY ?= 0
# Every run maps with the flow's area script; SYN_ABC_AREA=0 takes its speed script
SYN_ABC_AREA ?= 1
SYN_SUFFIX  := $(if $(filter 1,$(SYN_HIERARCHY)),_hier)
SYN_SECTIONS := "cells" "units" "setup WC" "paths WC" "hold BC" "failing setup endpoints by unit WC" \
                "failing hold endpoints by unit BC" "worst path of each failing unit WC" "worst path WC"
SYN_TARGET_CELLS := 200000

# Whole builds for make synth. SYN_BUILDS=large runs one alone, and its line replaces that
# build's line in the summary.
SYN_BUILDS ?= small large

# Unit file lists, after rtl/common.f
SYN_LIST_ime_aes     := rtl/ime_aes.f
SYN_LIST_ime_ghash   := rtl/ime_ghash.f
SYN_LIST_ime_line_dp := rtl/ime_line_dp.f
SYN_LIST_ime_ctr_cache := rtl/ime_meta.f
SYN_LIST_ime_recover := rtl/ime_recover.f
SYN_LIST_ime_reenc   := rtl/ime_reenc.f
SYN_LIST_ime_pverify := rtl/ime_tree.f
SYN_LIST_ime_root    := rtl/ime_meta.f
SYN_LIST_ime_tree_lvl := rtl/ime_tree.f

# A tree level run takes its level from LEVEL (1 unless set), and the level goes into its name
SYN_PARAMS_ime_tree_lvl = Level $(or $(LEVEL),1)
SYN_NAME_ime_tree_lvl = _l$(or $(LEVEL),1)
SYN_LIST_ime_mem_mst := rtl/ime_meta.f
SYN_LIST_ime_axi_slv := rtl/ime_host.f
# ime_mode sits in the top's list, so its run reads every unit's list as well
SYN_LIST_ime_mode    := $(filter-out rtl/common.f,$(UNIT_LISTS)) rtl/top.f

# Absolute paths of the sources in some .f lists
syn_sources = $(abspath $(shell sed -e 's://.*::' -e 's:#.*::' $(1)))

# The flow runs with a clean environment so that our command line stays out of it. ABC can
# hang when TERM is unset or dumb or TMPDIR is long, so both are set here.
SYN_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKEOVERRIDES -u MAKELEVEL TERM=xterm TMPDIR=/tmp \
           make -C $(FLOW_HOME) --no-print-directory \
           DESIGN_CONFIG=$(abspath syn/config.mk) SYN_DIR=$(abspath syn) NUM_CORES=$(SYN_CORES) \
           SYN_ABC_AREA=$(SYN_ABC_AREA)

# $(1) name, $(2) top module, $(3) sources, $(4) top parameters, $(5) 1 to keep the hierarchy
define syn_run
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "synth: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	@rm -rf $(SYN_BUILD)/$(1)
	@mkdir -p $(SYN_BUILD)/$(1)
	@echo "synth: $(1), log in $(SYN_BUILD)/$(1)/flow.log"
	@$(SYN_FLOW) WORK_HOME=$(abspath $(SYN_BUILD)/$(1)/orfs) SYN_NAME=$(1) SYN_TOP=$(2) \
	  SYN_FILES="$(3)" SYN_PARAMS="$(4)" SYN_HIERARCHY=$(5) synth > $(SYN_BUILD)/$(1)/flow.log 2>&1 || \
	  { tail -n 30 $(SYN_BUILD)/$(1)/flow.log; echo "synth: $(1) failed in synthesis"; exit 1; }
	$(call syn_report,$(1),$(2),$(3),$(4),$(5))
endef

# Timing and checks of a synthesized run, arguments as syn_run
define syn_report
	@$(SYN_FLOW) WORK_HOME=$(abspath $(SYN_BUILD)/$(1)/orfs) SYN_NAME=$(1) SYN_TOP=$(2) \
	  SYN_FILES="$(3)" SYN_PARAMS="$(4)" SYN_HIERARCHY=$(5) SYN_REPORT_DIR=$(abspath $(SYN_BUILD)/$(1)) \
	  RUN_SCRIPT=$(abspath syn/report.tcl) RUN_LOG_NAME_STEM=syn_report run \
	  > $(SYN_BUILD)/$(1)/report.log 2>&1 || \
	  { tail -n 30 $(SYN_BUILD)/$(1)/report.log; echo "synth: $(1) failed in timing"; exit 1; }
	@cp $(SYN_BUILD)/$(1)/orfs/reports/asap7/$(1)/base/synth_stat.txt $(SYN_BUILD)/$(1)/
	@for s in $(SYN_SECTIONS); do \
	  grep -qx "== $$s" $(SYN_BUILD)/$(1)/timing.rpt || \
	    { echo "synth: $(1) report lacks section '$$s'"; exit 1; }; \
	done
	@grep -q "Chip area" $(SYN_BUILD)/$(1)/synth_stat.txt || \
	  { echo "synth: $(1) synth_stat.txt lacks the area"; exit 1; }
	@grep -Eq "^$(1) cells [0-9]+ flops [0-9]+ macros [0-9]+ wns_wc -?[0-9.]+ ps levels [0-9]+ hold_bc -?[0-9.]+ ps$$" \
	  $(SYN_BUILD)/$(1)/summary.txt || \
	  { echo "synth: $(1) summary line is malformed"; exit 1; }
	@touch $(SYN_BUILD)/summary.txt
	@grep -v "^$(1) " $(SYN_BUILD)/summary.txt > $(SYN_BUILD)/summary.tmp || true
	@cat $(SYN_BUILD)/$(1)/summary.txt >> $(SYN_BUILD)/summary.tmp
	@mv $(SYN_BUILD)/summary.tmp $(SYN_BUILD)/summary.txt
	@cat $(SYN_BUILD)/$(1)/summary.txt
endef

.PHONY: synth synth-block $(addprefix synth-,$(SYN_BUILDS))

synth: $(addprefix synth-,$(SYN_BUILDS))
	@for b in $(SYN_BUILDS); do \
	  test -f $(SYN_BUILD)/ime_top_$$b/units.txt || { echo "synth: no unit table for $$b"; exit 1; }; \
	  echo "synth: units of ime_top_$$b"; cat $(SYN_BUILD)/ime_top_$$b/units.txt; \
	done
	@echo "synth: summary in $(SYN_BUILD)/summary.txt"
	@cat $(SYN_BUILD)/summary.txt
	@cells=$$(awk '$$1 == "ime_top_small" {print $$3}' $(SYN_BUILD)/summary.txt); \
	if [ -z "$$cells" ]; then \
	  echo "synth: the small build has no result, its cell target is not measured"; \
	elif [ $$cells -lt $(SYN_TARGET_CELLS) ]; then \
	  echo "synth: small build $$cells cells, under the $(SYN_TARGET_CELLS) target"; \
	else \
	  echo "synth: small build $$cells cells, target of under $(SYN_TARGET_CELLS) missed"; \
	fi

# A whole build is elaborated once by the flow, and split into one job for each unit below
# ime_top and one for the top's own logic with the units as boxes. Each job runs the flow's
# synthesis step on its own part of the elaborated design. The flow then joins the job
# netlists, links them and loads the result, so timing covers the paths between units.
# $(1) name, $(2) sources
define syn_whole
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "synth: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	@rm -rf $(SYN_BUILD)/$(1)
	@mkdir -p $(SYN_BUILD)/$(1)/jobs
	@echo "synth: $(1), log in $(SYN_BUILD)/$(1)/flow.log"
	@$(SYN_FLOW) WORK_HOME=$(abspath $(SYN_BUILD)/$(1)/elab) SYN_NAME=$(1) SYN_TOP=$(1) \
	  SYN_FILES="$(2)" SYN_HIERARCHY=1 do-yosys-canonicalize > $(SYN_BUILD)/$(1)/flow.log 2>&1 || \
	  { tail -n 30 $(SYN_BUILD)/$(1)/flow.log; echo "synth: $(1) failed in elaboration"; exit 1; }
	@$(PYTHON) syn/split.py $(SYN_BUILD)/$(1)/elab/results/asap7/$(1)/base/1_1_yosys_canonicalize.rtlil \
	  $(1) $(abspath $(SYN_BUILD)/$(1)/jobs)
	@$(YOSYS) -q -l $(SYN_BUILD)/$(1)/jobs/split.log -s $(SYN_BUILD)/$(1)/jobs/split.ys > /dev/null || \
	  { tail -n 30 $(SYN_BUILD)/$(1)/jobs/split.log; echo "synth: $(1) failed to split"; exit 1; }

	@# Jobs, largest first
	@echo "synth: $(1), $$(wc -l < $(SYN_BUILD)/$(1)/jobs/jobs.txt) jobs, $(SYN_JOBS) at a time"
	@cut -d " " -f 1,2 $(SYN_BUILD)/$(1)/jobs/jobs.txt | xargs -P $(SYN_JOBS) -n 2 sh -c ' \
	  start=$$(date +%s); \
	  $(SYN_FLOW) WORK_HOME=$(abspath $(SYN_BUILD)/$(1)/jobs)/$$0 SYN_NAME=$$0 SYN_TOP=$$1 \
	    SYN_FILES="$(2)" SYN_HIERARCHY=1 do-yosys > $(SYN_BUILD)/$(1)/jobs/$$0/job.log 2>&1 && \
	  echo "synth: $(1) job $$0 done in $$(( $$(date +%s) - start )) s" || \
	  echo "synth: $(1) job $$0 failed, log in $(SYN_BUILD)/$(1)/jobs/$$0/job.log"' \
	  | tee $(SYN_BUILD)/$(1)/jobs/status.txt
	@! grep -q " failed" $(SYN_BUILD)/$(1)/jobs/status.txt || { echo "synth: $(1) failed in synthesis"; exit 1; }
	@for job in $$(cut -d " " -f 1 $(SYN_BUILD)/$(1)/jobs/jobs.txt); do \
	  test -s $(SYN_BUILD)/$(1)/jobs/$$job/results/asap7/$$job/base/1_2_yosys.v || \
	    { echo "synth: $(1) job $$job wrote no netlist"; exit 1; }; \
	done

	@# Join, link and load
	@mkdir -p $(SYN_BUILD)/$(1)/orfs/reports/asap7/$(1)/base
	@$(PYTHON) syn/join.py $(1) $(SYN_BUILD)/$(1)/jobs $(SYN_BUILD)/$(1)/orfs/reports/asap7/$(1)/base/synth_stat.txt \
	  | tee -a $(SYN_BUILD)/$(1)/flow.log; test $${PIPESTATUS[0]} -eq 0
	@netlists=$$(awk -v ORS=" " '{ print "$(abspath $(SYN_BUILD)/$(1)/jobs)/" $$1 "/results/asap7/" $$1 "/base/1_2_yosys.v" }' \
	  $(SYN_BUILD)/$(1)/jobs/jobs.txt); \
	$(SYN_FLOW) WORK_HOME=$(abspath $(SYN_BUILD)/$(1)/orfs) SYN_NAME=$(1) SYN_TOP=$(1) SYN_FILES="$(2)" \
	  SYN_HIERARCHY=1 SYNTH_NETLIST_FILES="$$netlists" synth >> $(SYN_BUILD)/$(1)/flow.log 2>&1 || \
	  { tail -n 30 $(SYN_BUILD)/$(1)/flow.log; echo "synth: $(1) failed to load the joined netlist"; exit 1; }
	@! grep "module .* not found" $(SYN_BUILD)/$(1)/orfs/logs/asap7/$(1)/base/1_synth.log || \
	  { echo "synth: $(1) left modules unresolved in the link"; exit 1; }
	$(call syn_report,$(1),$(1),$(2),,1)
endef

# The lists are read directly, as $(TOP_LIST) is not rebuilt when a unit list is added
synth-small synth-large: synth-%:
	$(call syn_whole,ime_top_$*,$(call syn_sources,$(UNIT_LISTS) rtl/top.f))

# Timing report again on a whole build's netlist, after a change to syn/report.tcl
.PHONY: $(addprefix synth-report-,$(BUILDS))
$(addprefix synth-report-,$(BUILDS)): synth-report-%:
	@test -f $(SYN_BUILD)/ime_top_$*/orfs/results/asap7/ime_top_$*/base/1_synth.odb || \
	  { echo "synth-report: no netlist of ime_top_$*, run make synth-$* first"; exit 1; }
	$(call syn_report,ime_top_$*,ime_top_$*,$(call syn_sources,$(UNIT_LISTS) rtl/top.f),,1)

synth-block:
	@test -n "$(BLOCK)" && test -n "$(SYN_LIST_$(BLOCK))" || \
	  { echo "synth-block: BLOCK must be one of $(patsubst SYN_LIST_%,%,$(filter SYN_LIST_%,$(.VARIABLES)))"; exit 1; }
	@test "$(CFG)" = large || test "$(CFG)" = small || \
	  { echo "synth-block: CFG must be large or small"; exit 1; }
	@test -f syn/wrappers/$(BLOCK)_syn.sv || { echo "synth-block: no syn/wrappers/$(BLOCK)_syn.sv"; exit 1; }
	$(call syn_run,$(BLOCK)_$(CFG)$(SYN_NAME_$(BLOCK))$(SYN_SUFFIX),$(BLOCK)_syn,$(call syn_sources,rtl/common.f $(SYN_LIST_$(BLOCK))) \
	  $(abspath syn/wrappers/$(BLOCK)_syn.sv),Small $(if $(filter small,$(CFG)),1,0) $(SYN_PARAMS_$(BLOCK)),$(SYN_HIERARCHY))

# RAM wrappers mapped onto the macro models, checked against an array model
.PHONY: ram-macros
TESTS += ram-macros
SYN_RAM_SOURCES := rtl/ime_ram_1p.sv rtl/ime_ram_1r1w.sv -f syn/models/models.f \
                   syn/tb/ime_ram_macro_check.sv syn/tb/tb_ime_ram_macros.sv
ram-macros:
	@mkdir -p $(BUILD)/ram-macros
	$(VERILATOR) --lint-only -Wall --timing +define+IME_ASAP7_SRAM --top-module tb_ime_ram_macros \
	  $(SYN_RAM_SOURCES)
	$(SLANG) -q -D IME_ASAP7_SRAM --top tb_ime_ram_macros $(SYN_RAM_SOURCES)
	$(VERILATOR) $(VERILATOR_TB_FLAGS) +define+IME_ASAP7_SRAM --top-module tb_ime_ram_macros \
	  -Mdir $(BUILD)/ram-macros $(SYN_RAM_SOURCES)
	$(BUILD)/ram-macros/Vtb_ime_ram_macros $(call cov_run,ram_macros_both)
