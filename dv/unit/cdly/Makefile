# Coarse delay unit test

include ../build.mk

REPO_ROOT ?= $(abspath ../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/slice/cdly
VERILATOR ?= verilator
# The full configuration simulates long enough that -Og pays for itself. With
# coverage it compiled in 128 s rather than 85 s at -O0 and simulated in 43 s
# rather than 136 s, and the reduced configuration broke even.
VFLAGS = $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -CFLAGS -Og --x-assign unique --x-initial unique -j 2 -Wno-fatal -Wno-lint -Wno-style \
         --top-module tb_szb_cdly -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/cdly/cdly.f

.PHONY: test test_full test_reduced clean

test: test_reduced test_full

test_full test_reduced: test_%:
	@echo "building cdly test, $* configuration"
	@mkdir -p $(BUILD_DIR)/$*
	@cd $(REPO_ROOT) && $(VERILATOR) $(VFLAGS) $(if $(filter reduced,$*),-DCFG_REDUCED) \
	  --Mdir $(BUILD_DIR)/$* dv/unit/cdly/tb_szb_cdly.sv > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || (tail -20 $(BUILD_DIR)/$*/build.log; exit 1)
	$(BUILD_DIR)/$*/Vtb_szb_cdly +verilator+rand+reset+2 +verilator+seed+7

clean:
	rm -rf $(BUILD_DIR)
