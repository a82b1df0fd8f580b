FLOW_HOME ?= /opt/orfs/flow
PNR_DIR := $(CURDIR)/build/pnr
PNR_CORES ?= 4
PNR_FLOW = mkdir -p $(PNR_DIR) && cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES)

.PHONY: synth-engine pnr

synth-engine:
	$(PNR_FLOW) synth

pnr:
	$(PNR_FLOW) finish
