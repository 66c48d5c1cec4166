# Stock OpenROAD flow settings shared by every Esbjerg-IME synthesis run

# Set per run by syn/syn.mk
export PLATFORM           = asap7
export DESIGN_NAME        = $(SYN_TOP)
export DESIGN_NICKNAME    = $(SYN_NAME)
export VERILOG_FILES      = $(SYN_FILES)
export VERILOG_TOP_PARAMS = $(SYN_PARAMS)
export SDC_FILE           = $(SYN_DIR)/constraint.sdc

# The RAM wrappers map arrays over 4,096 bits to macros, and the clock gate wrapper takes the
# library's integrated clock gate, only under these defines
export VERILOG_DEFINES = -D IME_ASAP7_SRAM -D IME_ASAP7_CLKGATE

# Frontend and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# SYN_HIERARCHY=1 keeps large modules apart in synth_stat.txt
export SYNTH_HIERARCHICAL = $(or $(SYN_HIERARCHY),0)

# SYN_ABC_AREA=1 maps with our area script (syn/abc_area.script) instead of the flow's speed
# script. syn/synth.tcl puts it in place of the flow's area script, which ignores the clock
# period as a delay target.
export ABC_AREA = $(or $(SYN_ABC_AREA),0)
export SYNTH_SCRIPT = $(SYN_DIR)/synth.tcl
export IME_ABC_AREA_SCRIPT = $(SYN_DIR)/abc_area.script

# Every macro the RAM wrappers can choose
SYN_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 fakeram7_256x256 \
             fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SYN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Map at the slow corner, time at both. The macros have one library, used at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout. The hold margin covers the difference between the flow's estimate and the
# extracted wires at the fast corner.
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY    ?= 0.60
export HOLD_SLACK_MARGIN ?= 20
export TNS_END_PERCENT  ?= 100
