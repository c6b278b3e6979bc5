# Bargello-BDM build and check targets.
SHELL := /bin/bash
ROOT := $(abspath .)
VENV := $(ROOT)/.venv
PYTHON := $(VENV)/bin/python
BUILD := $(ROOT)/build
BUILDS := 1 2
JOBS ?= $(shell nproc)
MUTANT_JOBS ?= 6
CI_MUTANT_JOBS ?= 4
FORMAL_JOBS ?= 2
COVERAGE_DATA := $(BUILD)/coverage/data
TEST_TIMES := $(BUILD)/test_times.jsonl

SOURCES = $(shell $(PYTHON) -c "import sys; sys.path.insert(0, 'dv'); import bgl_sim; print(' '.join(str(s) for s in bgl_sim.file_list('bdm.f')))")

.PHONY: ci venv lint test elab formal mutants coverage regress prove targets acquisition reacquisition evm \
  implementation-loss diversity-gain verdict-threshold synth pnr gate-sim gate-reset clean

# one ci stage under /usr/bin/time, which keeps its wall and CPU seconds for the table at the end
CI_STAGE = /usr/bin/time -o $(BUILD)/ci/$(1).time -f "%e %U %S" $(MAKE) --no-print-directory $(1)

# The test run starts first and runs beside lint, elab, formal and the mutant rows, whose builds then
# find the tests' instrumented configurations in the compiler cache. Its log is printed last, then
# the coverage report, and every step runs even after another has failed. The stage times close the log.
ci: venv
	@command -v /usr/bin/time > /dev/null || { echo "ci: /usr/bin/time missing"; exit 1; }
	@rm -rf $(BUILD)/ci && mkdir -p $(BUILD)/ci
	@setsid -w $(call CI_STAGE,test) > $(BUILD)/ci/test.log 2>&1 & tests=$$!; \
	  trap 'kill -- -$$tests 2> /dev/null; exit 130' INT TERM; \
	  status=0; \
	  $(call CI_STAGE,lint) || status=1; \
	  echo "ci: lint ended at $$SECONDS s"; \
	  $(call CI_STAGE,elab) || status=1; \
	  echo "ci: elab ended at $$SECONDS s"; \
	  $(call CI_STAGE,formal) || status=1; \
	  echo "ci: formal ended at $$SECONDS s"; \
	  $(call CI_STAGE,mutants) MUTANT_JOBS=$(CI_MUTANT_JOBS) || status=1; \
	  echo "ci: mutants ended at $$SECONDS s"; \
	  wait $$tests || status=1; \
	  echo "ci: test ended at $$SECONDS s"; \
	  cat $(BUILD)/ci/test.log; \
	  $(call CI_STAGE,coverage) || status=1; \
	  for file in $(BUILD)/ci/*.time; do echo "$$(basename $$file .time) $$(tail -n 1 $$file)"; done | \
	    awk -v wall=$$SECONDS 'NF != 4 { print "ci: no time for " $$1; bad = 1; next } \
	      { printf "ci: %-8s wall %6.0f s  CPU %7.0f s\n", $$1, $$2, $$3 + $$4; cpu += $$3 + $$4 } \
	      END { printf "ci: all      wall %6.0f s  CPU %7.0f s (%.1f CPU-minutes)\n", wall, cpu, cpu / 60; exit bad }' \
	    || status=1; \
	  exit $$status

venv: $(VENV)/.installed

$(VENV)/.installed: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --upgrade pip
	$(VENV)/bin/pip install --quiet -r dv/requirements.txt
	touch $@

# every SystemVerilog file of the design, the checkers and the benches
SV_FILES = $(wildcard rtl/*/*.sv dv/sva/*.sv dv/formal/*.sv) $(shell find dv/tests -name '*.sv')

lint: venv
	@command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format missing"; exit 1; }
	@echo "lint: verible-verilog-format --verify"
	@bad=$$(for f in $(SV_FILES); do verible-verilog-format --verify $$f > /dev/null 2>&1 || echo $$f; done); \
	  if [ -n "$$bad" ]; then echo "not formatted with Verible:"; echo "$$bad"; exit 1; fi
	@for n in $(BUILDS); do \
	  echo "lint: verilator NUM_PATHS=$$n"; \
	  verilator --lint-only -Wall -Irtl/common rtl/lint.vlt $(SOURCES) \
	    --top-module bgl_bdm -GNUM_PATHS=$$n || exit 1; \
	  echo "lint: slang NUM_PATHS=$$n"; \
	  slang --top bgl_bdm -G NUM_PATHS=$$n $(SOURCES) || exit 1; \
	done

# Every test of CI on instrumented builds, slowest builds and longest tests first, one test handed out
# at a time. The times of the run go to $(TEST_TIMES) for dv/tests/durations.py.
test: venv
	@rm -rf $(COVERAGE_DATA) $(TEST_TIMES)
	BGL_COVERAGE=1 BGL_TIMES=$(TEST_TIMES) $(PYTHON) -m pytest -n $(JOBS) --dist load --maxschedchunk 1 \
	  --longest-first -m "not target and not regress" dv/tests

# line, branch and cover-point report of the last make test or make regress
coverage: venv
	$(PYTHON) dv/coverage_report.py --data $(COVERAGE_DATA)

# the whole suite, which a release runs: make test with the tests marked regress, then the report
regress: venv
	@rm -rf $(COVERAGE_DATA) $(TEST_TIMES)
	BGL_COVERAGE=1 BGL_TIMES=$(TEST_TIMES) $(PYTHON) -m pytest -n $(JOBS) --dist load --maxschedchunk 1 \
	  --longest-first -m "not target" dv/tests; status=$$?; \
	$(PYTHON) dv/coverage_report.py --data $(COVERAGE_DATA) || status=1; exit $$status

elab: venv
	@mkdir -p $(BUILD)/elab
	@printf '%s\n' $(SOURCES) > $(BUILD)/elab/sources.txt
	@for n in $(BUILDS); do \
	  echo "elab: yosys NUM_PATHS=$$n"; \
	  BGL_SOURCES=$(BUILD)/elab/sources.txt NUM_PATHS=$$n \
	    yosys -q -l $(BUILD)/elab/elab_$$n.log -c syn/elab.tcl || exit 1; \
	done

# SymbiYosys proofs in dv/formal; a proof listed in dv/formal/known_failures.txt is reported, not failed
formal: venv
	$(PYTHON) dv/formal/run_formal.py --jobs $(FORMAL_JOBS)

# instrumented like make test, so the copies share its builds in the compiler cache
mutants: venv
	BGL_COVERAGE=1 $(PYTHON) dv/mutants/run_mutants.py --ci --jobs $(MUTANT_JOBS)

# eqy proofs of the surviving mutants in dv/mutants/proved.tsv; not in ci, the M16 proof alone
# takes about 25 CPU-minutes
prove: venv
	$(PYTHON) dv/mutants/prove_equivalent.py --all

# every target measurement; the three below are subsets of it
targets: venv
	$(PYTHON) -m pytest -n $(JOBS) --dist load -m target dv/tests

# cold acquisition at Es/N0 6 dB per modulation, symbols to both lock detectors, and the lowest
# Es/N0 at which 8PSK with M_acq = 8 meets 2,048 symbols
acquisition: venv
	$(PYTHON) -m pytest -m target dv/tests/path/test_path.py -k acquisition; status=$$?; \
	$(PYTHON) -m pytest -s -m target dv/tests/path/test_path_rolloff.py -k sweep || status=1; exit $$status

# blockages of 10 ms to 2 s, symbols from the return to both lock detectors, and the results table
reacquisition: venv
	rm -rf $(BUILD)/reacq_results
	$(PYTHON) -m pytest -n $(JOBS) --dist load -m target dv/tests/reacq/test_reacq.py; status=$$?; \
	$(PYTHON) dv/tests/reacq/reacq_table.py || status=1; exit $$status

evm: venv
	$(PYTHON) -m pytest -m target dv/tests/perf -k evm

implementation-loss: venv
	$(PYTHON) -m pytest -m target dv/tests/perf -k loss

# selection gain of the diversity build at five Es/N0 pairs, each path alone against the selected stream
diversity-gain: venv
	rm -rf $(BUILD)/div_gain
	$(PYTHON) -m pytest -n 2 --dist load -m target dv/tests/diversity/test_div_gain.py; status=$$?; \
	cat $(BUILD)/div_gain/results.md || status=1; exit $$status

# blocked-UW verdicts per modulation at its lowest Es/N0 and 3 dB below, clean and slipped bursts
verdict-threshold: venv
	rm -rf $(BUILD)/verdict_threshold
	$(PYTHON) -m pytest -n 2 --dist load -m target dv/tests/path/test_path_verdict.py; status=$$?; \
	$(PYTHON) dv/tests/path/verdict_table.py || status=1; exit $$status

# whole-design synthesis and static timing of every unit and both builds, several hours on one core; needs FLOW_HOME
synth:
	syn/synth.sh

# layout of every unit, or of one with UNIT=name, in build/pnr/<unit>; hours on a few cores, needs FLOW_HOME
pnr:
	syn/pnr.sh $(UNIT)

# GATE-LEVEL CHECKS
# Both take the single-path netlist of make synth, or another one given as GATE_NETLIST.
GATE_NETLIST ?= $(BUILD)/synth/bgl_bdm/bgl_bdm.v
GATE_TEST ?= stream_dense
STDCELL_MODELS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
# Every simulator process is held under this many bytes of address space, so that a netlist too
# large for the machine stops with an error instead of taking the memory of other jobs.
GATE_MEMORY ?= 9000000000

# one top-level test on the RTL and then in Verilator on the netlist, with each cell replaced by its
# Liberty function; the output beats of both runs must match
gate-sim: venv
	@test -s $(GATE_NETLIST) || { echo "gate-sim: netlist $(GATE_NETLIST) missing, run make synth first"; exit 1; }
	@command -v prlimit > /dev/null || { echo "gate-sim: prlimit missing"; exit 1; }
	BGL_GATE_NETLIST=$(abspath $(GATE_NETLIST)) BGL_GATE_TEST=$(GATE_TEST) \
	  prlimit --as=$(GATE_MEMORY) $(PYTHON) -m pytest -p no:cacheprovider dv/gate/test_gate.py

# The netlist in Icarus with the ASAP7 cell models, from unknown state through reset. Every output
# port of the netlist must be checked by the bench, a port width that differs from the bench's
# fails, and a run that has not finished after GATE_RESET_SECONDS fails.
GATE_RESET_SECONDS ?= 5400
gate-reset:
	@test -s $(GATE_NETLIST) || { echo "gate-reset: netlist $(GATE_NETLIST) missing, run make synth first"; exit 1; }
	@test -d "$(STDCELL_MODELS)" || { echo "gate-reset: cell models missing, FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	@command -v prlimit > /dev/null || { echo "gate-reset: prlimit missing"; exit 1; }
	@mkdir -p $(BUILD)/gate
	@outputs=$$(sed -n '/^module bgl_bdm(/,/^endmodule/s/^ *output *\(\[[^]]*\] *\)\{0,1\}\([A-Za-z0-9_]*\);.*/\2/p' $(GATE_NETLIST)); \
	  test -n "$$outputs" || { echo "gate-reset: no output port of bgl_bdm found in $(GATE_NETLIST)"; exit 1; }; \
	  for port in $$outputs; do \
	    grep -q "check_[a-z]*(\"$$port\"" dv/gate/bgl_reset_bench.sv || { echo "gate-reset: output $$port is not checked"; exit 1; }; \
	  done; \
	  echo "gate-reset: every one of the $$(echo $$outputs | wc -w) output ports is checked"
	prlimit --as=$(GATE_MEMORY) iverilog -g2012 -o $(BUILD)/gate/reset.vvp -s bgl_reset_bench rtl/common/bgl_pkg.sv \
	  dv/gate/bgl_reset_bench.sv dv/gate/fakeram7_2048x39.sv dv/gate/fakeregfile_128x64.sv \
	  $(GATE_NETLIST) $(wildcard $(STDCELL_MODELS)/*RVT*.v) $(STDCELL_MODELS)/empty.v \
	  2> $(BUILD)/gate/reset_compile.log; status=$$?; \
	  grep -v "ifnone with an edge-sensitive path" $(BUILD)/gate/reset_compile.log >&2; \
	  test $$status -eq 0 || exit 1; \
	  ! grep -Eq "expects [0-9]+ bit.*given" $(BUILD)/gate/reset_compile.log || { echo "gate-reset: a port width differs"; exit 1; }
	timeout $(GATE_RESET_SECONDS) prlimit --as=$(GATE_MEMORY) vvp -n $(BUILD)/gate/reset.vvp | tee $(BUILD)/gate/reset.log; \
	  status=$${PIPESTATUS[0]}; \
	  grep -q '^PASS' $(BUILD)/gate/reset.log && exit $$status; exit 1

clean:
	rm -rf $(BUILD)
