# Summation and gain unit test

include ../build.mk

REPO_ROOT ?= $(abspath ../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/slice/sum
VERILATOR ?= verilator
VFLAGS = $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -CFLAGS -O0 --x-assign unique --x-initial unique -j 2 -Wno-fatal -Wno-lint -Wno-style \
         --top-module tb_szb_sum -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/sum/sum.f

.PHONY: test test_full test_reduced clean

test: test_reduced test_full

test_full test_reduced: test_%:
	@echo "building sum test, $* configuration"
	@mkdir -p $(BUILD_DIR)/$*
	@cd $(REPO_ROOT) && $(VERILATOR) $(VFLAGS) $(if $(filter reduced,$*),-DCFG_REDUCED) \
	  --Mdir $(BUILD_DIR)/$* dv/unit/sum/tb_szb_sum.sv > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || (tail -20 $(BUILD_DIR)/$*/build.log; exit 1)
	$(BUILD_DIR)/$*/Vtb_szb_sum +verilator+rand+reset+2 +verilator+seed+7

clean:
	rm -rf $(BUILD_DIR)
