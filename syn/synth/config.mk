export PLATFORM = asap7
export DESIGN_NAME = cln_top
export DESIGN_NICKNAME = cln_top

CLN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)
CLN_ENGINES ?= 4
CLN_CELLS ?= 64

# sources
export VERILOG_FILES = $(sort $(wildcard $(CLN_ROOT)/rtl/common/*.v)) \
                       $(sort $(wildcard $(CLN_ROOT)/rtl/host/*.v)) \
                       $(sort $(wildcard $(CLN_ROOT)/rtl/prof/*.v)) \
                       $(sort $(wildcard $(CLN_ROOT)/rtl/engine/*.v)) \
                       $(sort $(wildcard $(CLN_ROOT)/rtl/map/*.v)) \
                       $(CLN_ROOT)/rtl/cln_top.v
export VERILOG_INCLUDE_DIRS = $(CLN_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = NUM_ENGINES $(CLN_ENGINES) NUM_CELLS $(CLN_CELLS)
export VERILOG_DEFINES = -D CLN_ASAP7_MACROS
export SDC_FILE = $(CLN_ROOT)/syn/synth/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# map each engine and each array cell once, so that ABC never sees the whole flattened top
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(CLN_ROOT)/syn/synth/canonicalize.tcl
# no full-adder cells, so the adds keep the flow's parallel-prefix carry
export ADDER_MAP_FILE =

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# memory macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
