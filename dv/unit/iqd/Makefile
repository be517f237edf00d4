# IQ demodulator unit test

include ../build.mk

REPO_ROOT ?= $(abspath ../../..)
BUILD ?= $(REPO_ROOT)/build/iqd
PYTHON ?= python3
VERILATOR ?= verilator
SEED ?= 5
SOURCES = -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/iqd/iqd.f
VFLAGS = $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert --x-assign unique --x-initial unique -j 2 -Wno-fatal -Wno-lint \
         -Wno-style --top-module tb_szb_iqd

.PHONY: test test_full test_reduced sine_check lint clean

test: sine_check test_reduced test_full

# Regenerate the sine table and compare it with the committed package
sine_check:
	@echo "iqd: regenerating the sine table"
	@mkdir -p $(BUILD)/regen/rtl/iqd
	@cd $(REPO_ROOT) && $(PYTHON) scripts/gen_iqd_sine.py --root $(BUILD)/regen > /dev/null
	@cd $(REPO_ROOT) && cmp rtl/iqd/szb_iqd_sine_pkg.sv $(BUILD)/regen/rtl/iqd/szb_iqd_sine_pkg.sv
	@echo "iqd: sine table matches its generator"

test_full test_reduced: test_%:
	@echo "iqd: building the $* configuration"
	@mkdir -p $(BUILD)/$*
	@cd $(REPO_ROOT) && $(VERILATOR) $(VFLAGS) $(if $(filter reduced,$*),-DCFG_REDUCED) \
	  --Mdir $(BUILD)/$* $(SOURCES) dv/unit/iqd/tb_szb_iqd.sv > $(BUILD)/$*/build.log 2>&1 \
	  || (tail -30 $(BUILD)/$*/build.log; exit 1)
	@echo "iqd: running the $* configuration"
	$(PYTHON) run_iqd.py --binary $(BUILD)/$*/Vtb_szb_iqd --work $(BUILD)/$*/run --seed $(SEED) \
	  --beams $(if $(filter reduced,$*),2,4)

lint:
	cd $(REPO_ROOT) && $(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET $(SOURCES) --top-module szb_iqd
	cd $(REPO_ROOT) && slang --quiet $(SOURCES) --top szb_iqd

clean:
	rm -rf $(BUILD)
