# Delay generator unit test

include ../build.mk

REPO   ?= $(abspath ../../..)
BUILD  ?= $(REPO)/build/dgen
SIZES  ?= reduced
VFLAGS  = $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -CFLAGS -O0 -Wno-fatal -O2 --x-assign unique --x-initial unique
SOURCES = -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/dgen/dgen.f dv/unit/dgen/tb_dgen.sv
PYTHON ?= python3

.PHONY: test test-full clean

test: $(addprefix run-,$(SIZES))

test-full:
	$(MAKE) test SIZES="reduced full"

run-%:
	@mkdir -p $(BUILD)/$*
	@echo "dgen: building $* testbench"
	cd $(REPO) && verilator $(VFLAGS) $(if $(filter full,$*),+define+DGEN_FULL) \
	  --top-module tb_dgen --Mdir $(BUILD)/$*/obj -o tb_dgen $(SOURCES) > $(BUILD)/$*/build.log 2>&1 \
	  || (tail -30 $(BUILD)/$*/build.log; exit 1)
	$(PYTHON) $(REPO)/dv/unit/dgen/check_dgen.py gen --build $* --file $(BUILD)/$*/stim.txt
	@echo "dgen: running $* simulation"
	$(BUILD)/$*/obj/tb_dgen +stim=$(BUILD)/$*/stim.txt +dump=$(BUILD)/$*/dump.txt +verilator+seed+1 +verilator+rand+reset+2
	$(PYTHON) $(REPO)/dv/unit/dgen/check_dgen.py check --build $* --file $(BUILD)/$*/dump.txt

clean:
	rm -rf $(BUILD)
