# Transmit beamformer unit test

include ../build.mk

REPO_ROOT ?= $(abspath ../../..)
BUILD ?= $(REPO_ROOT)/build/txbf
VERILATOR ?= verilator
VFLAGS = $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -CFLAGS -O0 --x-assign unique --x-initial unique -j 2 -Wno-fatal -Wno-lint -Wno-style \
         --top-module tb_szb_txbf -f rtl/pkg/pkg.f -f rtl/txbf/txbf.f

.PHONY: test test_full test_reduced clean

test: test_reduced test_full

test_full test_reduced: test_%:
	@echo "building txbf test, $* configuration"
	@mkdir -p $(BUILD)/$*
	@cd $(REPO_ROOT) && $(VERILATOR) $(VFLAGS) $(if $(filter reduced,$*),-DCFG_REDUCED) \
	  --Mdir $(BUILD)/$* dv/unit/txbf/tb_szb_txbf.sv > $(BUILD)/$*/build.log 2>&1 \
	  || (tail -20 $(BUILD)/$*/build.log; exit 1)
	$(BUILD)/$*/Vtb_szb_txbf +verilator+rand+reset+2 +verilator+seed+7

clean:
	rm -rf $(BUILD)
