# Szolnok-BF build and test entry points

PYTHON ?= python3
JOBS ?= 4

.PHONY: all lint test elab clean

all: lint test elab

lint:
	bash scripts/lint.sh

test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS)

elab:
	bash scripts/elab.sh

clean:
	rm -rf build
