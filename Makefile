# Szolnok-BF build and test entry points

PYTHON ?= python3
JOBS ?= 4
BUILD_JOBS ?= 3

.PHONY: all lint test test-long test-casc-full elab formal mutants synth pnr gls clean tb-reduced tb-full

all: lint test elab

lint:
	bash scripts/lint.sh

# Either top-level testbench alone
tb-reduced tb-full: tb-%:
	$(MAKE) -C dv/tb BUILD=$* OUT=$(CURDIR)/build/test/tb_$* BUILD_JOBS=$(BUILD_JOBS)

# COVERAGE=1 builds and runs every test with coverage, for make coverage
COVERAGE ?= 0
COVERAGE_DIR := build/coverage
ifeq ($(COVERAGE),1)
COVERAGE_PATH := PATH="$(CURDIR)/$(COVERAGE_DIR)/bin:$$PATH"
COVERAGE_ARGS := --coverage $(COVERAGE_DIR)
endif

test:
ifeq ($(COVERAGE),1)
	$(PYTHON) scripts/coverage.py --prepare --out $(COVERAGE_DIR)
endif
	$(COVERAGE_PATH) $(PYTHON) dv/run_tests.py --jobs $(JOBS) --build-jobs $(BUILD_JOBS) $(COVERAGE_ARGS)

# Cases too long for a CI run, outside CI
test-long:
	$(MAKE) tb-full
	$(PYTHON) dv/run_tests.py --list dv/tests/long.list --timeout 7200 --jobs 1

# Two full-build chips on a 256-element array, outside CI for its run time
test-casc-full:
	$(PYTHON) dv/tests/run_casc_case.py dv/tests/cases/casc_full256.json --build-root build/test --timeout 7200

elab:
	bash scripts/elab.sh

# Prove the properties in dv/formal with SymbiYosys
formal:
	$(PYTHON) scripts/formal.py --jobs $(JOBS)

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

# Coverage of the last make test COVERAGE=1 (COVERAGE_FROM=test), or of a run of
# its own of the test list or of the tests named in COVERAGE_TESTS
COVERAGE_TESTS ?=
COVERAGE_JOBS ?= 3
COVERAGE_FROM ?=

.PHONY: coverage
coverage:
	$(PYTHON) scripts/coverage.py --jobs $(COVERAGE_JOBS) --out $(COVERAGE_DIR) \
	  $(if $(filter test,$(COVERAGE_FROM)),--from-test) $(COVERAGE_TESTS)

# Synthesize the full build, or one unit, and time it at the slow corner
SYNTH_TOP ?= szb_top

synth:
	SYNTH_TOP=$(SYNTH_TOP) SYNTH_WORK=$(CURDIR)/build/synth/$(SYNTH_TOP) bash syn/synth.sh

# Lay out the reduced build and report both corners
pnr:
	PNR_WORK=$(CURDIR)/build/pnr bash syn/pnr.sh

# Run one reduced case on the synthesized netlist of make pnr, from X in
# Icarus for its first cycles and whole in Verilator
gls:
	GLS_WORK=$(CURDIR)/build/gls bash dv/gls/gls.sh

clean:
	rm -rf build
