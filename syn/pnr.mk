FLOW_HOME ?= /opt/orfs/flow
PNR_DIR := $(CURDIR)/build/pnr
PNR_CORES ?= 4
# the units that make up the engine, each laid out as the design's top at the size set in syn/pnr/config.mk
PNR_UNITS := cln_unpack cln_band cln_array cln_term cln_ckpt cln_tb
# the parts of the map stage, each laid out as the design's top (make pnr-map)
PNR_MAP_UNITS := cln_map_table cln_map_ctx cln_map_seed_fetch cln_map_seed_hash cln_map_seed_window \
  cln_map_lookup cln_map_sort cln_map_chain_ctrl cln_map_chain_score cln_map_pick
UNIT ?= cln_engine
# the flow for one unit: $(call PNR_FLOW,unit) target
PNR_FLOW = mkdir -p $(PNR_DIR) && cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_DIR) NUM_CORES=$(PNR_CORES) CLN_UNIT=$(1)
# the run folder of a unit, as config.mk names it
pnr_variant = $(1)$(addprefix _,$(or $(CELLS),$(shell sed -n 's/^PNR_CELLS_$(1) ?= *//p' syn/pnr/config.mk)))
pnr_report_log = $(PNR_DIR)/logs/asap7/cln_engine/$(call pnr_variant,$(1))/pnr_report.log

.PHONY: synth-engine pnr pnr-map pnr-unit pnr-report pnr-report-unit \
	$(addprefix pnr-flow-,$(PNR_UNITS) $(PNR_MAP_UNITS) cln_engine)

synth-engine:
	$(call PNR_FLOW,cln_engine) synth

# every unit, then the figures of every unit; a unit whose flow fails is still reported (as missing), so
# the report names every unit that misses, and the target fails if any unit misses or any flow failed
pnr:
	status=0; \
	$(MAKE) --no-print-directory --keep-going $(addprefix pnr-flow-,$(PNR_UNITS)) || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-map:
	status=0; \
	$(MAKE) --no-print-directory --keep-going $(addprefix pnr-flow-,$(PNR_MAP_UNITS)) || status=1; \
	$(MAKE) --no-print-directory pnr-report PNR_UNITS="$(PNR_MAP_UNITS)" || status=1; \
	exit $$status

# one unit, e.g. make pnr-unit UNIT=cln_tb (CELLS=8 lays it out at another size)
pnr-unit:
	status=0; \
	$(MAKE) --no-print-directory pnr-flow-$(UNIT) || status=1; \
	$(MAKE) --no-print-directory pnr-report-unit UNIT=$(UNIT) || status=1; \
	exit $$status

$(addprefix pnr-flow-,$(PNR_UNITS) $(PNR_MAP_UNITS) cln_engine): pnr-flow-%:
	$(call PNR_FLOW,$*) $(if $(CELLS),CLN_CELLS=$(CELLS)) finish

pnr-report:
	status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-report-unit UNIT=$$unit || status=1; \
	done; \
	exit $$status

# the flow's run target pipes through tee, so the verdict is read from the log
pnr-report-unit:
	rm -f $(call pnr_report_log,$(UNIT))
	-$(call PNR_FLOW,$(UNIT)) $(if $(CELLS),CLN_CELLS=$(CELLS)) run RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl \
	  RUN_LOG_NAME_STEM=pnr_report
	@if grep -qx "layout figures met" $(call pnr_report_log,$(UNIT)) 2>/dev/null; then \
	  echo "$(UNIT): layout figures met"; \
	else \
	  echo "$(UNIT): layout figures missed or missing"; exit 1; \
	fi
