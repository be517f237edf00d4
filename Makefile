# Szolnok-BF build and test entry points

PYTHON ?= python3
JOBS ?= 4
BUILD_JOBS ?= 3

.PHONY: all lint test elab mutants clean tb-reduced tb-full

all: lint test elab

lint:
	bash scripts/lint.sh

# Build both top-level testbenches first, so the cases only run them
tb-reduced tb-full: tb-%:
	$(MAKE) -C dv/tb BUILD=$* OUT=$(CURDIR)/build/test/tb_$* BUILD_JOBS=$(BUILD_JOBS)

test:
	$(MAKE) -j2 tb-reduced tb-full
	$(PYTHON) dv/run_tests.py --jobs $(JOBS)

elab:
	bash scripts/elab.sh

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

clean:
	rm -rf build
