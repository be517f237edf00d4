# Fine delay unit test

include ../build.mk

REPO_ROOT ?= $(abspath ../../..)
BUILD_DIR ?= $(REPO_ROOT)/build/slice/fdly
VERILATOR ?= verilator
VFLAGS = $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -CFLAGS -O0 --x-assign unique --x-initial unique -j 2 -Wno-fatal -Wno-lint -Wno-style \
         --top-module tb_szb_fdly -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/fdly/fdly.f

.PHONY: test test_full test_reduced coef_check clean

test: coef_check test_reduced test_full

# Regenerate the coefficient files and compare them with the committed ones
coef_check:
	@echo "regenerating the coefficient table"
	@mkdir -p $(BUILD_DIR)/regen
	@cd $(REPO_ROOT) && python3 scripts/gen_coefficients.py --root $(BUILD_DIR)/regen
	@cd $(REPO_ROOT) && diff -q $(BUILD_DIR)/regen/rtl/fdly/szb_fdly_coef_pkg.sv rtl/fdly/szb_fdly_coef_pkg.sv \
	  && diff -q $(BUILD_DIR)/regen/doc/coefficients.rst doc/coefficients.rst \
	  && echo "coefficient files match their generator"

test_full test_reduced: test_%:
	@echo "building fdly test, $* configuration"
	@mkdir -p $(BUILD_DIR)/$*
	@cd $(REPO_ROOT) && python3 dv/unit/fdly/expand_coefficients.py doc/coefficients.rst $(BUILD_DIR)/$*/coef.hex
	@cd $(REPO_ROOT) && $(VERILATOR) $(VFLAGS) $(if $(filter reduced,$*),-DCFG_REDUCED) \
	  --Mdir $(BUILD_DIR)/$* dv/unit/fdly/tb_szb_fdly.sv > $(BUILD_DIR)/$*/build.log 2>&1 \
	  || (tail -20 $(BUILD_DIR)/$*/build.log; exit 1)
	$(BUILD_DIR)/$*/Vtb_szb_fdly +verilator+rand+reset+2 +verilator+seed+7 +coef_file=$(BUILD_DIR)/$*/coef.hex

clean:
	rm -rf $(BUILD_DIR)
