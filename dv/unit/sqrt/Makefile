# Square-root primitive unit test

REPO  ?= $(abspath ../../..)
BUILD ?= $(REPO)/build/sqrt
VFLAGS = +incdir+dv/unit --binary --timing --assert -CFLAGS -O0 -Wall -Wno-fatal -Wno-DECLFILENAME \
         --x-assign unique --x-initial unique

.PHONY: test clean

test:
	@mkdir -p $(BUILD)
	@echo "sqrt: building testbench"
	cd $(REPO) && verilator $(VFLAGS) --top-module tb_szb_sqrt --Mdir $(BUILD)/obj -o tb_szb_sqrt \
	  rtl/prim/szb_sqrt.sv dv/unit/sqrt/tb_szb_sqrt.sv > $(BUILD)/build.log 2>&1 \
	  || (tail -30 $(BUILD)/build.log; exit 1)
	@echo "sqrt: running simulation"
	$(BUILD)/obj/tb_szb_sqrt +verilator+seed+1 +verilator+rand+reset+2

clean:
	rm -rf $(BUILD)
