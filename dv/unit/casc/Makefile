# Cascade link unit test

include ../build.mk

REPO_ROOT ?= $(abspath ../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/slice/casc
VERILATOR ?= verilator
VFLAGS = $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -CFLAGS -O0 --x-assign unique --x-initial unique -j 2 -Wno-fatal -Wno-lint -Wno-style \
         --top-module tb_szb_casc -f rtl/pkg/pkg.f -f rtl/casc/casc.f

.PHONY: test test_full test_reduced lint clean

test: test_reduced test_full

test_full test_reduced: test_%:
	@echo "building casc test, $* configuration"
	@mkdir -p $(BUILD_DIR)/$*
	@cd $(REPO_ROOT) && $(VERILATOR) $(VFLAGS) $(if $(filter reduced,$*),-DCFG_REDUCED) \
	  --Mdir $(BUILD_DIR)/$* dv/unit/casc/tb_szb_casc.sv > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || (tail -20 $(BUILD_DIR)/$*/build.log; exit 1)
	$(BUILD_DIR)/$*/Vtb_szb_casc +verilator+rand+reset+2 +verilator+seed+7

# Lint both builds of the unit as scripts/lint.sh lints the top
lint:
	@cd $(REPO_ROOT) && echo "lint: verilator -Wall on casc_lint_top" \
	  && verilator --lint-only -Wall -Wno-SYNCASYNCNET -f rtl/pkg/pkg.f -f rtl/casc/casc.f \
	     dv/unit/casc/casc_lint_top.sv --top-module casc_lint_top \
	  && echo "lint: slang on casc_lint_top" \
	  && slang --quiet -f rtl/pkg/pkg.f -f rtl/casc/casc.f dv/unit/casc/casc_lint_top.sv \
	     --top casc_lint_top \
	  && echo "lint: PASS"

clean:
	rm -rf $(BUILD_DIR)
