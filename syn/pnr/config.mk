export PLATFORM = asap7
export DESIGN_NAME = cln_engine
export DESIGN_NICKNAME = cln_engine

CLN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

# sources
export VERILOG_FILES = $(sort $(wildcard $(CLN_ROOT)/rtl/common/*.v)) \
                       $(sort $(wildcard $(CLN_ROOT)/rtl/engine/*.v))
export VERILOG_INCLUDE_DIRS = $(CLN_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = NUM_CELLS 16
export VERILOG_DEFINES = -D CLN_ASAP7_MACROS
export SDC_FILE = $(CLN_ROOT)/syn/pnr/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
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
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
