# Danube-D2D build entry points. See doc/flow.rst.
#   make lint    Verilator -Wall, slang and Verible format check (scripts/lint.sh)
#   make test    build and run every test under dv/tests (scripts/run_tests.py), the seeds of
#                the tier SEEDS; with COVERAGE=1 the builds are instrumented and every seed
#                writes its coverage data
#   make coverage  merge the coverage data of the last make test in BUILD and report RTL line
#                and branch coverage and the covergroup bins against the targets
#                (scripts/coverage_report.py); run after make test COVERAGE=1 with the same
#                TESTS and SEEDS
#   make ci      the CI command (.ci/run): lint, test with COVERAGE=1 and SEEDS=ci, elab,
#                coverage, formal and mutants, each run even if an earlier one failed
#                (scripts/ci.sh)
#   make elab    Yosys elaboration check: latches, loops, undriven and multiply driven nets
#   make formal  SymbiYosys proofs of the small control blocks (dv/formal, scripts/formal.py)
#   make mutants planted one-line RTL faults, each run against its test (dv/mutants,
#                scripts/mutants.py)
#   make all     lint test elab
#   make synth   synthesis of one configuration with the OpenROAD flow (CONFIG=rfctl or bbdfe;
#                syn/synth.mk, syn/README.rst)
#   make gates   gate-level checks of the netlist of make synth (CONFIG=rfctl; scripts/gates.sh,
#                doc/flow.rst); not part of make all
#   make clean   remove the build folder
# Variables: BUILD (build folder), JOBS (parallel jobs), TESTS (test name filters for make test
# and make coverage), SEEDS (ci: each test's CI_SEEDS, else its first seed; all: every seed of
# its SEEDS), COVERAGE (1: instrumented test builds, 0: plain builds).

BUILD ?= build
JOBS ?= $(shell nproc)
TESTS ?=
COVERAGE ?= 0
SEEDS ?= ci
PYTHON ?= python3

.PHONY: all ci lint test elab coverage formal mutants gates clean

all: lint test elab

include syn/synth.mk

lint:
	scripts/lint.sh $(BUILD) $(JOBS)

test:
	$(PYTHON) scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) --seeds $(SEEDS) \
	  $(if $(filter 1,$(COVERAGE)),--coverage) $(TESTS)

coverage:
	$(PYTHON) scripts/coverage_report.py --build $(BUILD) --seeds $(SEEDS) $(TESTS)

ci:
	scripts/ci.sh $(BUILD) $(JOBS)

elab:
	scripts/elab.sh $(BUILD) $(JOBS)

formal:
	$(PYTHON) scripts/formal.py --build $(BUILD) --jobs $(JOBS)

mutants:
	$(PYTHON) scripts/mutants.py --build $(BUILD) --jobs $(JOBS)

gates:
	scripts/gates.sh $(CONFIG) $(BUILD) $(JOBS)

clean:
	rm -rf $(BUILD)
