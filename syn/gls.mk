FLOW_HOME ?= /opt/orfs/flow
# the size in dv/gls/config.py must match
GLS_ENGINES := 1
GLS_CELLS := 64
GLS_DIR := $(CURDIR)/build/gls
GLS_NETLIST := $(GLS_DIR)/cln_top_e$(GLS_ENGINES)c$(GLS_CELLS).v
GLS_PLATFORM := $(FLOW_HOME)/platforms/asap7
GLS_SEQ_LIB := $(GLS_PLATFORM)/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
GLS_LIBS := $(addprefix $(GLS_DIR)/lib/asap7sc7p5t_,$(addsuffix .lib,AO_RVT_TT_nldm_211120 \
	INVBUF_RVT_TT_nldm_220122 OA_RVT_TT_nldm_211120 SIMPLE_RVT_TT_nldm_211120))
GLS_RTL := $(shell cat rtl/cln_common.f rtl/cln_units.f | grep '\.v$$') rtl/include/cln_defs.vh

.PHONY: gls gls-netlist

# netlist simulation in icarus, reset from x and one top-level test
gls: $(GLS_NETLIST)
	$(PYTHON) dv/gls/run_gls.py --netlist $(GLS_NETLIST) --cells $(GLS_PLATFORM)/verilog/stdcell

gls-netlist: $(GLS_NETLIST)

$(GLS_DIR)/lib/%.lib: $(GLS_PLATFORM)/lib/NLDM/%.lib.gz
	mkdir -p $(@D)
	gzip -dc $< > $@

$(GLS_NETLIST): $(GLS_RTL) syn/gls/synth.tcl $(GLS_LIBS)
	mkdir -p $(GLS_DIR)
	CLN_FILELIST=rtl/cln.f CLN_ENGINES=$(GLS_ENGINES) CLN_CELLS=$(GLS_CELLS) CLN_SEQ_LIB=$(GLS_SEQ_LIB) \
	  CLN_LIBS="$(GLS_LIBS)" CLN_NETLIST=$@.tmp yosys -q -l $(GLS_DIR)/synth.log -c syn/gls/synth.tcl
	mv $@.tmp $@
