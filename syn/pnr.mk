FLOW_HOME ?= /opt/orfs/flow
PNR_DIR := $(CURDIR)/build/pnr
PNR_CORES ?= 4
PNR_FLOW = mkdir -p $(PNR_DIR) && cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES)
PNR_REPORT_LOG := $(PNR_DIR)/logs/asap7/cln_engine/base/pnr_report.log

.PHONY: synth-engine pnr pnr-report

synth-engine:
	$(PNR_FLOW) synth

pnr:
	$(PNR_FLOW) finish
	$(MAKE) pnr-report

# the flow's run target pipes through tee, so the verdict is read from the log
pnr-report:
	rm -f $(PNR_REPORT_LOG)
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl RUN_LOG_NAME_STEM=pnr_report
	grep -qx "layout figures met" $(PNR_REPORT_LOG)
