# Safety limiter unit test

include ../build.mk

REPO_ROOT ?= $(abspath ../../..)
BUILD ?= $(REPO_ROOT)/build/safe
VERILATOR ?= verilator
VFLAGS = $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -CFLAGS -O0 --x-assign unique --x-initial unique -j 2 -Wno-fatal -Wno-lint -Wno-style \
         --top-module tb_szb_safe -f rtl/pkg/pkg.f -f rtl/safe/safe.f

.PHONY: test test_full test_reduced formal clean

test: test_reduced test_full

test_full test_reduced: test_%:
	@echo "building safe test, $* configuration"
	@mkdir -p $(BUILD)/$*
	@cd $(REPO_ROOT) && $(VERILATOR) $(VFLAGS) $(if $(filter reduced,$*),-DCFG_REDUCED) \
	  --Mdir $(BUILD)/$* dv/unit/safe/tb_szb_safe.sv > $(BUILD)/$*/build.log 2>&1 \
	  || (tail -20 $(BUILD)/$*/build.log; exit 1)
	$(BUILD)/$*/Vtb_szb_safe +verilator+rand+reset+2 +verilator+seed+7

# Prove the clamp and burst properties in the shared formal flow
formal:
	cd $(REPO_ROOT) && python3 scripts/formal.py pulser_clamp burst_limit --build-root $(BUILD)/formal

clean:
	rm -rf $(BUILD)
