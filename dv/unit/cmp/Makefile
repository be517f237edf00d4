# Compounding unit test

include ../build.mk

REPO_ROOT ?= $(abspath ../../..)
BUILD ?= $(REPO_ROOT)/build/cmp
VERILATOR ?= verilator
SEED ?= 17
SOURCES = -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/cmp/cmp.f
# The test feeds lines that break the group order on purpose, so the two assertions that
# flag them are replaced by the test's own count of those lines
VFLAGS = $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -CFLAGS -O1 --x-assign unique --x-initial unique -j 2 \
         -Wno-fatal -Wno-lint -Wno-style -DSZB_CMP_ORDER_EXPECTED --top-module tb_szb_cmp

.PHONY: test test_full test_reduced lint clean

test: test_reduced test_full

test_full test_reduced: test_%:
	@echo "cmp: building the $* configuration"
	@mkdir -p $(BUILD)/$*
	@cd $(REPO_ROOT) && $(VERILATOR) $(VFLAGS) $(if $(filter reduced,$*),-DCFG_REDUCED) \
	  --Mdir $(BUILD)/$* $(SOURCES) dv/unit/cmp/tb_szb_cmp.sv > $(BUILD)/$*/build.log 2>&1 \
	  || (tail -30 $(BUILD)/$*/build.log; exit 1)
	@echo "cmp: running the $* configuration"
	@$(BUILD)/$*/Vtb_szb_cmp +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
	  | tee $(BUILD)/$*/run.log
	@grep -q "^cmp: PASS" $(BUILD)/$*/run.log

lint:
	cd $(REPO_ROOT) && $(VERILATOR) --lint-only -Wall -Wno-SYNCASYNCNET $(SOURCES) --top-module szb_cmp
	cd $(REPO_ROOT) && slang --quiet $(SOURCES) --top szb_cmp

clean:
	rm -rf $(BUILD)
