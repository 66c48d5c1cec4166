# Checks of synthesized netlists, outside make test. gate-reset and gate-test read the
# netlist that make synth-small (or synth-large, with GATE_CFG=large) left in the build
# folder, gate-root that of one synthesized unit.

IVERILOG     ?= iverilog
VVP          ?= vvp
GATE_CFG     ?= small
GATE_TOP     := ime_top_$(GATE_CFG)
GATE_BUILD   := $(BUILD)/gate/$(GATE_CFG)
GATE_NETLIST ?= $(BUILD)/syn/$(GATE_TOP)/orfs/results/asap7/$(GATE_TOP)/base/1_2_yosys.v
GATE_TEST    ?= top_smoke
GATE_STDCELL := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LIBERTY := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_MACROS  := $(filter-out syn/models/ime_sim_%,$(shell sed -e 's://.*::' syn/models/models.f))
# Combinational cells only. The flops and latches come from our own models.
GATE_LIBS    := $(sort $(wildcard $(addprefix $(GATE_LIBERTY)/asap7sc7p5t_,$(addsuffix _RVT_SS_*.lib.gz,AO INVBUF OA SIMPLE))))
GATE_CELLS   := syn/models/asap7_seq_cells.sv dv/gate/asap7_icg_cells.sv
GATE_ROOT_NETLIST ?= $(BUILD)/syn/ime_root_small/orfs/results/asap7/ime_root_small/base/1_2_yosys.v
GATE_DEFINES := $(if $(filter large,$(GATE_CFG)),+define+IME_GATE_LARGE,)

.PHONY: gate-reset gate-test gate-netlist gate-root gate-root-netlist

gate-netlist:
	@test -n "$(FLOW_HOME)" && test -d "$(GATE_STDCELL)" || \
	  { echo "gate: FLOW_HOME does not hold the ASAP7 cell models"; exit 1; }
	@test -s $(GATE_NETLIST) || \
	  { echo "gate: no netlist at $(GATE_NETLIST), run make synth-$(GATE_CFG) first"; exit 1; }

# Port widths and handshake masks of the build, from the package
$(GATE_BUILD)/ports.vh: dv/gate/ime_gate_ports.sv rtl/ime_pkg.sv
	@mkdir -p $(GATE_BUILD)/ports
	@$(VERILATOR) --binary -Wno-fatal $(GATE_DEFINES) -Mdir $(GATE_BUILD)/ports -o ports \
	  rtl/ime_pkg.sv dv/gate/ime_gate_ports.sv --top-module ime_gate_ports > $(GATE_BUILD)/ports.log 2>&1 || \
	  { tail -n 20 $(GATE_BUILD)/ports.log; exit 1; }
	@$(GATE_BUILD)/ports/ports | grep '^`define' > $@
	@test $$(wc -l < $@) -eq 13 || { echo "gate: port header incomplete"; exit 1; }

# Reset from unknown state in Icarus with the cells' own models, whose flops start at x
gate-reset: gate-netlist $(GATE_BUILD)/ports.vh
	@echo "gate-reset: $(GATE_TOP), compile"
	@start=$$(date +%s); \
	$(IVERILOG) -g2012 -DGATE_TOP=$(GATE_TOP) -o $(GATE_BUILD)/reset.vvp \
	  $(GATE_BUILD)/ports.vh dv/gate/tb_gate_reset.v $(GATE_NETLIST) \
	  $(sort $(wildcard $(GATE_STDCELL)/asap7sc7p5t_*_RVT_*.v)) $(GATE_STDCELL)/empty.v \
	  syn/models/ime_sim_fakeram.sv syn/models/ime_sim_fakeregfile.sv $(GATE_MACROS) \
	  > $(GATE_BUILD)/reset_build.log 2>&1 || { tail -n 30 $(GATE_BUILD)/reset_build.log; exit 1; }; \
	echo "gate-reset: compiled in $$(( $$(date +%s) - start )) s"; \
	start=$$(date +%s); \
	$(VVP) -n $(GATE_BUILD)/reset.vvp | tee $(GATE_BUILD)/reset.log; \
	grep -q "gate-reset: PASS" $(GATE_BUILD)/reset.log || exit 1; \
	echo "gate-reset: ran in $$(( $$(date +%s) - start )) s"

# Verilator takes no UDP tables. Yosys therefore turns each combinational cell of a netlist
# into the logic of its Liberty function and flattens the design, while the flops, latches
# and macros stay instances of our models. A cell with neither stops the run.
# $(1) netlist, $(2) top module, $(3) output
define gate_flat
	@mkdir -p $(dir $(3))
	@test $(words $(GATE_LIBS)) -eq 4 || { echo "gate: ASAP7 Liberty files missing in $(GATE_LIBERTY)"; exit 1; }
	@TMPDIR=/tmp $(YOSYS) -q -l $(basename $(3)).log -p " \
	  read_liberty -ignore_miss_func $(GATE_LIBS); \
	  read_verilog -sv -lib $(GATE_MACROS) $(GATE_CELLS); \
	  read_verilog $(1); \
	  hierarchy -check -top $(2); flatten -noscopeinfo; opt_clean; \
	  write_verilog -noattr $(3)" > /dev/null || { tail -n 30 $(basename $(3)).log; exit 1; }
endef

# One top-level case on the netlist in Verilator. The bench leaves out its performance
# monitor, which probes signals inside the RTL.
$(GATE_BUILD)/flat.v: $(GATE_NETLIST) $(GATE_CELLS)
	@echo "gate-test: $(GATE_TOP), cell functions from Liberty"
	$(call gate_flat,$(GATE_NETLIST),$(GATE_TOP),$@)

# Verilator holds about 13 GB for the small netlist, so it only writes the C++ and has
# ended before the compiler starts. The C++ comes to some 320 MB in about 270 files and is
# compiled file by file without optimization, which the one short case can afford.
$(GATE_BUILD)/tb/tb: $(GATE_BUILD)/flat.v $(GATE_CELLS) $(wildcard dv/tb/*.sv dv/tb/*.svh)
	@mkdir -p $(GATE_BUILD)/tb
	@echo "gate-test: $(GATE_TOP), bench build"
	@start=$$(date +%s); \
	$(VERILATOR) --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
	  --x-assign unique --x-initial unique -Idv/tb dv/tb/tb.vlt \
	  $(if $(filter small,$(GATE_CFG)),+define+IME_TB_SMALL) +define+IME_TB_GATE +define+IME_TB_NO_PERF \
	  rtl/ime_pkg.sv $(GATE_BUILD)/flat.v $(GATE_CELLS) -f syn/models/models.f $(TB_TOP_BENCH) dv/tb/tb_top.sv \
	  --top-module tb_top -Mdir $(GATE_BUILD)/tb -o tb > $(GATE_BUILD)/tb_build.log 2>&1 || \
	  { tail -n 40 $(GATE_BUILD)/tb_build.log; exit 1; }; \
	echo "gate-test: C++ written in $$(( $$(date +%s) - start )) s"; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(GATE_BUILD)/tb -f Vtb_top.mk -j $(JOBS) \
	  OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 >> $(GATE_BUILD)/tb_build.log 2>&1 || \
	  { tail -n 40 $(GATE_BUILD)/tb_build.log; exit 1; }; \
	echo "gate-test: compiled in $$(( $$(date +%s) - start )) s"

gate-test: gate-netlist $(GATE_BUILD)/tb/tb
	@start=$$(date +%s); \
	$(GATE_BUILD)/tb/tb +test=$(GATE_TEST) +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
	  | tee $(GATE_BUILD)/test.log; \
	test $${PIPESTATUS[0]} -eq 0 && grep -q "^1 passed, 0 failed" $(GATE_BUILD)/test.log || exit 1; \
	echo "gate-test: $(GATE_TEST) ran in $$(( $$(date +%s) - start )) s"

# The ime_root unit bench on the small netlist of make synth-block BLOCK=ime_root CFG=small,
# which proves the cell models on a unit before the whole build
GATE_ROOT_BUILD := $(BUILD)/gate/root

$(GATE_ROOT_BUILD)/flat.v: $(GATE_ROOT_NETLIST) $(GATE_CELLS)
	@echo "gate-root: cell functions from Liberty"
	$(call gate_flat,$(GATE_ROOT_NETLIST),ime_root_syn,$@)

$(GATE_ROOT_BUILD)/tb/tb: $(GATE_ROOT_BUILD)/flat.v $(GATE_CELLS) dv/gate/ime_root_gate.sv dv/root/tb_ime_root.sv
	@mkdir -p $(@D)
	@echo "gate-root: bench build"
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
	  -j $(JOBS) --x-assign unique --x-initial unique -Idv/common -DSMALL \
	  rtl/ime_pkg.sv $(GATE_ROOT_BUILD)/flat.v $(GATE_CELLS) dv/gate/ime_root_gate.sv dv/root/tb_ime_root.sv \
	  --top-module tb_ime_root -Mdir $(@D) -o tb > $(GATE_ROOT_BUILD)/tb_build.log 2>&1 || \
	  { tail -n 40 $(GATE_ROOT_BUILD)/tb_build.log; exit 1; }

gate-root-netlist:
	@test -s $(GATE_ROOT_NETLIST) || \
	  { echo "gate-root: no netlist at $(GATE_ROOT_NETLIST), run make synth-block BLOCK=ime_root CFG=small"; exit 1; }

gate-root: gate-root-netlist $(GATE_ROOT_BUILD)/tb/tb
	$(GATE_ROOT_BUILD)/tb/tb +verilator+seed+7 +verilator+rand+reset+2 | tee $(GATE_ROOT_BUILD)/test.log; \
	  test $${PIPESTATUS[0]} -eq 0
