# ime_clk_gate unit test in Verilator and in Icarus, with the simulation latch and with the
# synthesis cell on its gate-level model

IVERILOG ?= iverilog
VVP      ?= vvp

CLK_GATE_BUILD := $(BUILD)/clk_gate
CLK_GATE_FILES := rtl/ime_clk_gate.sv dv/gate/asap7_icg_cells.sv dv/clk_gate/tb_ime_clk_gate.sv
CLK_GATE_FORMS := latch cell
CLK_GATE_DEFINE_cell := -DIME_ASAP7_CLKGATE
CLK_GATE_BINS := $(foreach f,$(CLK_GATE_FORMS),$(CLK_GATE_BUILD)/$(f)/verilator/tb $(CLK_GATE_BUILD)/$(f)/icarus.vvp)

TESTS += test-clk-gate

.PHONY: test-clk-gate lint-clk-gate

# DECLFILENAME: the cell model file holds a library cell
$(CLK_GATE_BUILD)/%/verilator/tb: $(CLK_GATE_FILES) dv/clk_gate/unit.mk
	@mkdir -p $(@D)
	@$(VERILATOR) --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-SYNCASYNCNET -Wno-DECLFILENAME \
	  --timescale 1ns/1ps --x-assign unique --x-initial unique $(CLK_GATE_DEFINE_$*) $(CLK_GATE_FILES) \
	  --top-module tb_ime_clk_gate -Mdir $(@D) -o tb > $(CLK_GATE_BUILD)/$*/verilator_build.log 2>&1 || \
	  { tail -n 30 $(CLK_GATE_BUILD)/$*/verilator_build.log; exit 1; }

$(CLK_GATE_BUILD)/%/icarus.vvp: $(CLK_GATE_FILES) dv/clk_gate/unit.mk
	@mkdir -p $(@D)
	@$(IVERILOG) -g2012 $(CLK_GATE_DEFINE_$*) -o $@ $(CLK_GATE_FILES) > $(CLK_GATE_BUILD)/$*/icarus_build.log 2>&1 || \
	  { tail -n 30 $(CLK_GATE_BUILD)/$*/icarus_build.log; exit 1; }

# Every run must end with PASS
test-clk-gate: $(CLK_GATE_BINS)
	@set -e; for form in $(CLK_GATE_FORMS); do \
	  echo "test-clk-gate: $$form, verilator"; \
	  $(CLK_GATE_BUILD)/$$form/verilator/tb +verilator+rand+reset+2 +verilator+seed+5 \
	    $(call cov_run,clk_gate_$$form) > $(CLK_GATE_BUILD)/$$form/verilator.log; \
	  grep "^tb_ime_clk_gate" $(CLK_GATE_BUILD)/$$form/verilator.log; \
	  grep -qx PASS $(CLK_GATE_BUILD)/$$form/verilator.log; \
	  echo "test-clk-gate: $$form, icarus"; \
	  $(VVP) -n $(CLK_GATE_BUILD)/$$form/icarus.vvp > $(CLK_GATE_BUILD)/$$form/icarus.log; \
	  grep "^tb_ime_clk_gate" $(CLK_GATE_BUILD)/$$form/icarus.log; \
	  grep -qx PASS $(CLK_GATE_BUILD)/$$form/icarus.log; \
	done

# The wrapper in both forms
lint-clk-gate:
	$(VERILATOR) --lint-only -Wall rtl/ime_clk_gate.sv --top-module ime_clk_gate
	$(SLANG) -q rtl/ime_clk_gate.sv --top ime_clk_gate
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME -DIME_ASAP7_CLKGATE rtl/ime_clk_gate.sv \
	  dv/gate/asap7_icg_cells.sv --top-module ime_clk_gate
	$(SLANG) -q -D IME_ASAP7_CLKGATE rtl/ime_clk_gate.sv dv/gate/asap7_icg_cells.sv --top ime_clk_gate
