PYTHON ?= build/venv/bin/python
TOP ?= cln_top
BUILDS := cln cln_no_traceback cln_no_protein cln_no_adaptive
REDUCED := no_traceback no_protein no_adaptive
JOBS ?= $(shell nproc)
# simulations yield the processor to the proofs and lint that run beside them in make ci, because the
# proofs have a wall-clock time limit
LOW_PRIORITY := nice -n 10

.PHONY: ci lint elab test test-model test-reduced formal coverage mutants $(addprefix lint-,$(BUILDS)) \
	$(addprefix elab-,$(BUILDS)) $(addprefix test-,$(REDUCED))

# the model's self-tests time the model, so they run before the other stages, which then run side by side,
# the longest first, each scaling its own processes with JOBS
ci:
	status=0; \
	$(MAKE) test-model || status=1; \
	$(MAKE) -j$(JOBS) --keep-going --output-sync=target coverage formal mutants test-reduced lint elab || status=1; \
	exit $$status

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --quiet --lint-only -Wall --top-module $(TOP) -f rtl/$*.f
	slang -q --top $(TOP) -f rtl/$*.f -f rtl/cln_checkers.f

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	mkdir -p build/elab
	CLN_TOP=$(TOP) CLN_FILELIST=rtl/$*.f yosys -q -l build/elab/$*.log -c syn/elab.tcl

test: test-model
	$(PYTHON) dv/run.py -j $(JOBS)

test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

test-reduced: $(addprefix test-,$(REDUCED))

$(addprefix test-,$(REDUCED)): test-%:
	$(LOW_PRIORITY) $(PYTHON) dv/run.py tests_$* -j $(JOBS)

FORMAL := cln_engine_ends cln_band_rows cln_disp_tags cln_wr_tags cln_prof_pins cln_fetch_reads cln_ckpt_loads cln_lane_jobs cln_disp_lengths cln_prof_headers cln_disp_slots cln_disp_maps
FORMAL_TASKS := $(foreach proof,$(FORMAL),$(proof)_prove $(proof)_cover)
FORMAL_JOBS ?= 3

.PHONY: $(addprefix formal-,$(FORMAL_TASKS))

formal:
	mkdir -p build/formal
	$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_TASKS))

# sby reads its files relative to the working directory, so each task runs in dv/formal
$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	@rm -rf build/formal/$*
	@cd dv/formal && sby -f -d ../../build/formal/$* $(patsubst %_prove,%,$(patsubst %_cover,%,$*)).sby \
	  $(lastword $(subst _, ,$*)) > ../../build/formal/$*.log 2>&1 || (tail -n 20 ../../build/formal/$*.log; exit 1)
	@tail -n 1 build/formal/$*.log

# the verdict of the top-level suite and the unit testbenches comes from their coverage builds
coverage:
	$(LOW_PRIORITY) $(PYTHON) dv/coverage/run.py -j $(JOBS)

mutants:
	$(LOW_PRIORITY) $(PYTHON) dv/mutants/run.py -j $(JOBS)

-include syn/pnr.mk
-include syn/synth.mk
-include syn/gls.mk
