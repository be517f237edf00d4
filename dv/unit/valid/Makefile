# Validator unit test

REPO := $(abspath ../../..)
BUILD := $(REPO)/build/valid
PYTHON ?= python3
VERILATOR ?= verilator
CHECKS := $(REPO)/dv/unit/szb_unit_check.svh
SOURCES := $(REPO)/rtl/pkg/szb_pkg.sv $(REPO)/rtl/prim/szb_fifo.sv $(REPO)/rtl/prim/szb_sqrt.sv $(REPO)/rtl/prim/szb_ram_1r1w.sv $(addprefix $(REPO)/,$(shell cat $(REPO)/rtl/valid/valid.f))
# The simulations of this test run long, so the evaluation code is compiled at
# -O1, which makes them five to nine times faster, and the initial code at -O0
OPT := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
VFLAGS := --binary --timing --assert $(OPT) -Wall -Wno-fatal -O2 -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	--top-module tb_szb_valid -I$(REPO)/rtl/valid -I$(REPO)/dv/unit

.PHONY: test run-pair run-math run-reduced run-full lint clean

# Each run builds only its own testbench, so that a failing run stops the test
# before the later builds. The reduced run comes first because it covers the
# most logic for its cost.
test: run-reduced run-pair run-math run-full

run-pair: $(BUILD)/pair/Vtb_szb_valid_pair
	@echo "valid: running the transmit term test"
	$(PYTHON) build_images.py --config reduced --out $(BUILD)/pair --pair-vectors 3000
	$(BUILD)/pair/Vtb_szb_valid_pair +vectors=$(BUILD)/pair/pair_vectors.txt

run-math: $(BUILD)/math/Vtb_szb_valid_math
	@echo "valid: running the scale and direction test"
	$(BUILD)/math/Vtb_szb_valid_math

run-reduced: $(BUILD)/reduced/Vtb_szb_valid
	@echo "valid: building the reduced images"
	$(PYTHON) build_images.py --config reduced --out $(BUILD)/cases_reduced
	@echo "valid: running the reduced build"
	$(BUILD)/reduced/Vtb_szb_valid +cases=$(BUILD)/cases_reduced/cases.txt

run-full: $(BUILD)/full/Vtb_szb_valid
	@echo "valid: building the full images"
	$(PYTHON) build_images.py --config full --out $(BUILD)/cases_full
	@echo "valid: running the full build"
	$(BUILD)/full/Vtb_szb_valid +cases=$(BUILD)/cases_full/cases.txt

$(BUILD)/full/Vtb_szb_valid: $(SOURCES) $(CHECKS) tb_szb_valid.sv
	@mkdir -p $(BUILD)/full
	$(VERILATOR) $(VFLAGS) -GReduced=0 -Mdir $(BUILD)/full $(SOURCES) tb_szb_valid.sv

$(BUILD)/reduced/Vtb_szb_valid: $(SOURCES) $(CHECKS) tb_szb_valid.sv
	@mkdir -p $(BUILD)/reduced
	$(VERILATOR) $(VFLAGS) -GReduced=1 -Mdir $(BUILD)/reduced $(SOURCES) tb_szb_valid.sv

$(BUILD)/math/Vtb_szb_valid_math: $(SOURCES) $(CHECKS) tb_szb_valid_math.sv
	@mkdir -p $(BUILD)/math
	$(VERILATOR) --binary --timing --assert $(OPT) -Wall -Wno-fatal -Wno-UNUSEDPARAM -O2 --top-module tb_szb_valid_math -I$(REPO)/dv/unit \
	  -Mdir $(BUILD)/math $(SOURCES) tb_szb_valid_math.sv

$(BUILD)/pair/Vtb_szb_valid_pair: $(SOURCES) $(CHECKS) tb_szb_valid_pair.sv
	@mkdir -p $(BUILD)/pair
	$(VERILATOR) --binary --timing --assert $(OPT) -Wall -Wno-fatal -Wno-UNUSEDPARAM -O2 --top-module tb_szb_valid_pair -I$(REPO)/dv/unit \
	  -Mdir $(BUILD)/pair $(SOURCES) tb_szb_valid_pair.sv

lint:
	@for reduced in 0 1; do \
	  echo "valid: verilator lint, Reduced=$$reduced"; \
	  $(VERILATOR) --lint-only -Wall $(SOURCES) szb_valid_lint.sv --top-module szb_valid_lint \
	    -GReduced=$$reduced || exit 1; \
	  echo "valid: slang, Reduced=$$reduced"; \
	  slang $(SOURCES) szb_valid_lint.sv --top szb_valid_lint -G Reduced=$$reduced || exit 1; \
	done

clean:
	rm -rf $(BUILD)

