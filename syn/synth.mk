SYNTH_ENGINES ?= 4
SYNTH_CELLS ?= 64
SYNTH_CORES ?= 2
SYNTH_VARIANT := e$(SYNTH_ENGINES)c$(SYNTH_CELLS)
SYNTH_DIR := $(CURDIR)/build/synth
SYNTH_FLOW = mkdir -p $(SYNTH_DIR) && cd $(SYNTH_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/synth/config.mk WORK_HOME=$(SYNTH_DIR) FLOW_VARIANT=$(SYNTH_VARIANT) \
	NUM_CORES=$(SYNTH_CORES) CLN_ENGINES=$(SYNTH_ENGINES) CLN_CELLS=$(SYNTH_CELLS)

.PHONY: synth synth-timing

# full top through synthesis, then timing of the netlist before placement
synth:
	$(SYNTH_FLOW) synth
	$(MAKE) synth-timing

# The timing reads the WC libraries alone, because it reports setup at WC only and the full top with both
# scenes loaded passes 11 GB.
synth-timing:
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/synth/timing.tcl RUN_LOG_NAME_STEM=1_3_timing CORNERS=WC
