# OpenROAD flow settings for bedrock_mcu on ASAP7: the stock flow's synthesis and layout of the
# whole block with its 2048x39 program memory macro.

# Repository root, found from this file's own location so that the flow runs from any folder
BEDROCK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM    = asap7
export DESIGN_NAME = bedrock_mcu

# The synthesis file list is the one source of truth for which RTL files make the block
export VERILOG_FILES        = $(addprefix $(BEDROCK_ROOT)/,$(shell grep -v '^\s*\#' $(BEDROCK_ROOT)/rtl/synth.f))
export VERILOG_INCLUDE_DIRS = $(BEDROCK_ROOT)/rtl
# Drops the assertion macros and simulation-only checks, as lint and elab do
export VERILOG_DEFINES      = -D SYNTHESIS
export SDC_FILE             = $(BEDROCK_ROOT)/flow/constraints.sdc

# The slang frontend reads the SystemVerilog (packages, structs, enums) that Yosys's own cannot
export SYNTH_HDL_FRONTEND = slang
# Skips the generic synth ABC pass; the flow maps logic to ASAP7 cells with its own Liberty ABC step
export SYNTH_ARGS         = -noabc

# Program memory: one fakeram7_2048x39 macro, a black box in synthesis taken from its LEF and Liberty
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib

# Synthesis maps against the slow corner; timing is checked at slow (WC) and fast (BC). The macro
# has one Liberty view, used at both corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# A 2 um keep-out around the macro instead of the platform's 10 um, which would waste the core
export MACRO_PLACE_HALO = 2 2
# No full/half-adder cells: the half adder's timing arcs differ between the SS and FF libraries
export ADDER_MAP_FILE   =

# Fixed floorplan: the macro is 20.3 um x 166.6 um, so the core must be taller than the macro
# plus its halo; the width gives the standard cells (about 1,800 um^2) roughly 30 % utilization
export DIE_AREA  = 0 0 70 190
export CORE_AREA = 5 5 65 185

# Hold repair at clock-tree synthesis and global routing works on estimated parasitics: with a
# zero margin it left the program memory macro's enables, against their 50 ps hold time, 15.5 ps
# short once routed and extracted, so repair aims 30 ps above each hold requirement (ps, the
# platform's time unit)
export HOLD_SLACK_MARGIN = 30
