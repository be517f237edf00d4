# Receiver unit test and lint

include ../build.mk

SHELL := /bin/bash
ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/rxin
FILES := -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/rxin/rxin.f
VFLAGS := $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -O2 -Wno-lint -Wno-style -Wno-fatal --x-assign unique --x-initial unique
CONFIGS := full reduced
reduced_PARAM := -GReduced=1
full_PARAM := -GReduced=0

.PHONY: test lint clean sim-full sim-reduced

test: lint $(addprefix sim-,$(CONFIGS))
	@echo "[rxin] PASS: lint and simulation of both builds"

# Build and run one configuration
sim-full sim-reduced: sim-%:
	@mkdir -p $(BUILD)/$*
	cd $(ROOT) && verilator $(VFLAGS) $($*_PARAM) $(FILES) dv/unit/rxin/tb_rxin.sv \
	  --top-module tb_rxin --Mdir $(BUILD)/$*/obj -o tb_rxin > $(BUILD)/$*/build.log 2>&1 \
	  || (tail -30 $(BUILD)/$*/build.log; echo "[rxin] FAIL: $* build"; exit 1)
	cd $(BUILD)/$* && ./obj/tb_rxin +verilator+seed+1 +verilator+rand+reset+2 2>&1 | tee sim.log; \
	  status=$${PIPESTATUS[0]}; \
	  grep -q "rxin: PASS," sim.log && [ $$status -eq 0 ] \
	  || (echo "[rxin] FAIL: $* simulation (exit $$status)"; exit 1)

# Verilator and slang lint of both builds
lint:
	@mkdir -p $(BUILD)
	cd $(ROOT) && for r in 0 1; do \
	  echo "[rxin] lint Reduced=$$r"; \
	  verilator --lint-only -Wall $(FILES) dv/unit/rxin/rxin_lint_top.sv \
	    --top-module rxin_lint_top -GReduced=$$r || exit 1; \
	  slang --top rxin_lint_top -GReduced=$$r $(FILES) dv/unit/rxin/rxin_lint_top.sv \
	    -Wextra --error-limit=20 > $(BUILD)/slang_$$r.log 2>&1 \
	    || { cat $(BUILD)/slang_$$r.log; exit 1; }; \
	  grep -q "0 errors, 0 warnings" $(BUILD)/slang_$$r.log \
	    || { cat $(BUILD)/slang_$$r.log; exit 1; }; \
	done

# Planted bugs in copies of the RTL, each must fail the reduced test
clean:
	rm -rf $(BUILD)
