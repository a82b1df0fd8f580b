export PLATFORM = asap7

CLN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

# unit under layout
# The whole engine (about 209,000 cells at 16 cells) does not finish detailed routing within a few hours, so
# the engine is laid out unit by unit, each unit as the design's top. CLN_UNIT is one of the units below or
# cln_engine. CLN_CELLS is the engine's NUM_CELLS whose unit parameters are used; each unit has the size it
# is laid out at by default (see PNR_CELLS_<unit>).
CLN_UNIT ?= cln_engine
CLN_UNITS := cln_unpack cln_band cln_array cln_term cln_ckpt cln_tb
# The map stage is laid out part by part, each part as the design's top (it has no size parameter). The bank
# multiplexer cln_map_route is left out, because its 1,016 ports do not fit the die's edge at this utilization
# and it holds a single register.
CLN_MAP_UNITS := cln_map_table cln_map_ctx cln_map_seed_fetch cln_map_seed_hash cln_map_seed_window \
  cln_map_lookup cln_map_sort cln_map_chain_ctrl cln_map_chain_score cln_map_pick

# the size each unit is laid out at by default: 16 cells, except where a unit at 16 cells does not fit about two
# hours of flow or the memory left to a layout run (see the README's layout results)
PNR_CELLS_cln_engine ?= 16
PNR_CELLS_cln_unpack ?= 16
PNR_CELLS_cln_band ?= 16
PNR_CELLS_cln_array ?= 4
PNR_CELLS_cln_term ?= 16
PNR_CELLS_cln_ckpt ?= 16
PNR_CELLS_cln_tb ?= 16
$(if $(filter $(CLN_UNIT),cln_engine $(CLN_UNITS) $(CLN_MAP_UNITS)),,\
  $(error CLN_UNIT=$(CLN_UNIT) is not cln_engine or one of $(CLN_UNITS) $(CLN_MAP_UNITS)))
CLN_CELLS ?= $(PNR_CELLS_$(CLN_UNIT))

export DESIGN_NAME = $(CLN_UNIT)
export DESIGN_NICKNAME = cln_engine
# one run folder per unit and size, so units and sizes run side by side without sharing results or logs
export FLOW_VARIANT = $(CLN_UNIT)$(if $(CLN_CELLS),_$(CLN_CELLS))

ifeq ($(filter $(CLN_UNIT),$(CLN_MAP_UNITS)),)

# unit parameters, as cln_engine sets them at CLN_CELLS
# They are read from the sources, so that they follow the shared definitions and the engine: each value is
# the localparam or instance parameter of that name, with NUM_CELLS put in for the engine's parameter.
CLN_DEFS := $(CLN_ROOT)/rtl/include/cln_defs.vh
CLN_ENGINE_V := $(CLN_ROOT)/rtl/engine/cln_engine.v
cln_localparam = $(strip $(shell sed -n 's/^ *localparam *$(1) *= *\([^;]*\);.*/\1/p' $(2) | head -n 1))
cln_instparam = $(strip $(shell sed -n 's/^ *\.$(1) *( *\([0-9]*\) *).*/\1/p' $(CLN_ENGINE_V) | head -n 1))
cln_eval = $(strip $(shell echo $$(($(subst NUM_CELLS,$(CLN_CELLS),$(1))))))

# the flow builds the default configuration, with protein, so a row has CLN_PROT_SYMS entries
CLN_PE_CKPT_W := $(call cln_localparam,CLN_PE_CKPT_W,$(CLN_DEFS))
CLN_STEP_COPY_CELLS := $(call cln_localparam,CLN_STEP_COPY_CELLS,$(CLN_DEFS))
CLN_ROW_W := $(call cln_eval,$(call cln_localparam,CLN_PROT_SYMS,$(CLN_DEFS)) * \
                             $(call cln_localparam,CLN_SUB_W,$(CLN_DEFS)))
CLN_RES_DEPTH := $(call cln_localparam,RES_DEPTH,$(CLN_ENGINE_V))
CLN_REWIND := $(call cln_instparam,REWIND)
CLN_LATE_W := $(call cln_instparam,LATE_W)
CLN_COPIES := $(call cln_eval,(NUM_CELLS + $(CLN_STEP_COPY_CELLS) - 1) / $(CLN_STEP_COPY_CELLS))
CLN_CELLS_CKPT_W := $(call cln_eval,$(CLN_PE_CKPT_W) * NUM_CELLS)
CLN_BAND_CKPT_W := $(call cln_eval,$(call cln_localparam,BAND_CKPT_W,$(CLN_ENGINE_V)))
CLN_CKPT_W := $(call cln_eval,$(CLN_CELLS_CKPT_W) + $(CLN_BAND_CKPT_W))

$(foreach v,CLN_PE_CKPT_W CLN_STEP_COPY_CELLS CLN_ROW_W CLN_RES_DEPTH CLN_REWIND CLN_LATE_W CLN_COPIES \
    CLN_CELLS_CKPT_W CLN_BAND_CKPT_W CLN_CKPT_W,$(if $($(v)),,$(error $(v) could not be read from the sources)))

CLN_PARAMS_cln_engine = NUM_CELLS $(CLN_CELLS)
CLN_PARAMS_cln_unpack = NUM_CELLS $(CLN_CELLS) ROW_W $(CLN_ROW_W) REWIND $(CLN_REWIND)
CLN_PARAMS_cln_band = NUM_CELLS $(CLN_CELLS) ROW_W $(CLN_ROW_W) RES_DEPTH $(CLN_RES_DEPTH) \
                      CKPT_W $(CLN_BAND_CKPT_W) COPIES $(CLN_COPIES)
CLN_PARAMS_cln_array = NUM_CELLS $(CLN_CELLS) ROW_W $(CLN_ROW_W) CKPT_W $(CLN_CELLS_CKPT_W) \
                       COPIES $(CLN_COPIES)
CLN_PARAMS_cln_term = NUM_CELLS $(CLN_CELLS) RES_DEPTH $(CLN_RES_DEPTH)
CLN_PARAMS_cln_ckpt = DATA_W $(CLN_CKPT_W) LATE_W $(CLN_LATE_W)
CLN_PARAMS_cln_tb = NUM_CELLS $(CLN_CELLS)

endif

# sources
export VERILOG_FILES = $(sort $(wildcard $(CLN_ROOT)/rtl/common/*.v)) \
                       $(sort $(wildcard $(CLN_ROOT)/rtl/$(if $(filter $(CLN_UNIT),$(CLN_MAP_UNITS)),map,engine)/*.v))
export VERILOG_INCLUDE_DIRS = $(CLN_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = $(CLN_PARAMS_$(CLN_UNIT))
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

# hold repair margin
# The checkpoint store's RAM macro takes its write data and address straight from flip-flops, with a 50 ps hold
# time. Hold repair after clock tree synthesis and global routing sees estimated parasitics, and on the routed
# clock tree those inputs lost 3.7 ps at the BC corner (31 endpoints), and still 0.4 ps with a 10 ps margin, so
# cln_ckpt repairs hold to a 15 ps margin. A margin of 30 ps ran into the repair's buffer limit.
PNR_HOLD_MARGIN_cln_ckpt ?= 15
export HOLD_SLACK_MARGIN = $(or $(PNR_HOLD_MARGIN_$(CLN_UNIT)),0)

# hold repair buffer limit
# The inputs of the unpacker and the checkpoint store take the full hold guard band of syn/pnr/constraint.sdc,
# and their hold repair needs more buffers than the flow's limit of 20% of the instances (RSZ-0060 at clock
# tree synthesis), so these two units repair hold up to 40% (syn/pnr/hold_repair.tcl).
PNR_HOLD_BUFFER_PERCENT_cln_unpack ?= 40
PNR_HOLD_BUFFER_PERCENT_cln_ckpt ?= 40
export CLN_HOLD_BUFFER_PERCENT = $(PNR_HOLD_BUFFER_PERCENT_$(CLN_UNIT))

# output hold margin
# The unpacker's tree at global routing was about 46 ps longer than the routed one, and its outputs missed
# hold at BC by 46 ps against a repair to 0 ps, so the repair of its outputs keeps a margin of 60 ps
# (syn/pnr/hold_repair.tcl).
PNR_OUTPUT_HOLD_MARGIN_cln_unpack ?= 60
export CLN_OUTPUT_HOLD_MARGIN = $(PNR_OUTPUT_HOLD_MARGIN_$(CLN_UNIT))
export PRE_CTS_TCL = $(CLN_ROOT)/syn/pnr/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(CLN_ROOT)/syn/pnr/hold_repair.tcl

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
