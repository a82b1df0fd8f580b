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

FORMAL := cln_prof_pins cln_disp_tags cln_wr_tags cln_fetch_reads

# each proof runs in dv/formal because sby reads its files relative to the working directory
formal:
	mkdir -p build/formal
	set -e; for proof in $(FORMAL); do \
	  for task in prove cover; do \
	    rm -rf build/formal/$${proof}_$$task; \
	    (cd dv/formal && sby -f -d ../../build/formal/$${proof}_$$task $$proof.sby $$task); \
	  done; \
	done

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
