PYTHON ?= build/venv/bin/python
TOP ?= cln_top
BUILDS := cln cln_no_traceback cln_no_protein cln_no_adaptive

.PHONY: ci lint elab test test-model formal coverage mutants mutants-units $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

ci: lint elab formal test mutants-units

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --quiet --lint-only -Wall --top-module $(TOP) -f rtl/$*.f
	slang -q --top $(TOP) -f rtl/$*.f -f rtl/cln_checkers.f

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	mkdir -p build/elab
	CLN_TOP=$(TOP) CLN_FILELIST=rtl/$*.f yosys -q -l build/elab/$*.log -c syn/elab.tcl

test: test-model
	$(PYTHON) dv/run.py

test-model:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

FORMAL := cln_engine_ends cln_disp_tags cln_wr_tags cln_prof_pins cln_fetch_reads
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

# the top-level suite and the unit testbenches, built with coverage in build/cov
coverage:
	$(PYTHON) dv/coverage/run.py

# rows of units whose own testbench passes run in CI, the rest with make mutants
mutants-units:
	$(PYTHON) dv/mutants/run.py --suites rdma,array

mutants:
	$(PYTHON) dv/mutants/run.py

-include syn/pnr.mk
-include syn/synth.mk
-include syn/gls.mk
