# Bargello-BDM build and check targets.
SHELL := /bin/bash
ROOT := $(abspath .)
VENV := $(ROOT)/.venv
PYTHON := $(VENV)/bin/python
BUILD := $(ROOT)/build
BUILDS := 1 2
JOBS ?= $(shell nproc)

SOURCES = $(shell $(PYTHON) -c "import sys; sys.path.insert(0, 'dv'); import bgl_sim; print(' '.join(str(s) for s in bgl_sim.file_list('bdm.f')))")

.PHONY: ci venv lint test elab mutants targets acquisition evm implementation-loss synth clean

# the test run goes last, so its summary closes the log
ci: lint elab mutants test

venv: $(VENV)/.installed

$(VENV)/.installed: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --upgrade pip
	$(VENV)/bin/pip install --quiet -r dv/requirements.txt
	touch $@

lint: venv
	@for n in $(BUILDS); do \
	  echo "lint: verilator NUM_PATHS=$$n"; \
	  verilator --lint-only -Wall -Irtl/common rtl/lint.vlt $(SOURCES) \
	    --top-module bgl_bdm -GNUM_PATHS=$$n || exit 1; \
	  echo "lint: slang NUM_PATHS=$$n"; \
	  slang --top bgl_bdm -G NUM_PATHS=$$n $(SOURCES) || exit 1; \
	done

test: venv
	$(PYTHON) -m pytest -n $(JOBS) --dist load -m "not target" dv/tests

elab: venv
	@mkdir -p $(BUILD)/elab
	@printf '%s\n' $(SOURCES) > $(BUILD)/elab/sources.txt
	@for n in $(BUILDS); do \
	  echo "elab: yosys NUM_PATHS=$$n"; \
	  BGL_SOURCES=$(BUILD)/elab/sources.txt NUM_PATHS=$$n \
	    yosys -q -l $(BUILD)/elab/elab_$$n.log -c syn/elab.tcl || exit 1; \
	done

mutants: venv
	$(PYTHON) dv/mutants/run_mutants.py --ci

# every target measurement; the three below are subsets of it
targets: venv
	$(PYTHON) -m pytest -n $(JOBS) --dist load -m target dv/tests

# cold acquisition at Es/N0 6 dB per modulation, symbols to both lock detectors
acquisition: venv
	$(PYTHON) -m pytest -m target dv/tests/path/test_path.py -k acquisition

evm: venv
	$(PYTHON) -m pytest -m target dv/tests/perf -k evm

implementation-loss: venv
	$(PYTHON) -m pytest -m target dv/tests/perf -k loss

# whole-design synthesis and static timing, about 70 minutes; needs FLOW_HOME
synth:
	syn/synth.sh

clean:
	rm -rf $(BUILD)
