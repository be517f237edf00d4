# Pulser model self-test

include ../build.mk

REPO_ROOT ?= $(abspath ../../..)
BUILD ?= $(REPO_ROOT)/build/pulser
VERILATOR ?= verilator
VFLAGS = $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -CFLAGS -O0 -j 2 -Wno-fatal -Wno-lint -Wno-style \
         --top-module tb_szb_pulser_model -f rtl/pkg/pkg.f

.PHONY: test clean

test:
	@echo "building the pulser model test"
	@mkdir -p $(BUILD)
	@cd $(REPO_ROOT) && $(VERILATOR) $(VFLAGS) --Mdir $(BUILD) dv/tb/szb_tb_pkg.sv \
	  dv/tb/szb_pulser_model.sv dv/unit/pulser/tb_szb_pulser_model.sv > $(BUILD)/build.log 2>&1 \
	  || (tail -20 $(BUILD)/build.log; exit 1)
	$(BUILD)/Vtb_szb_pulser_model

clean:
	rm -rf $(BUILD)
