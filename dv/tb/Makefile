# Top-level testbench builds

SHELL     := /bin/bash
ROOT      := $(abspath ../..)
BUILD     ?= reduced
# single is the one-chip testbench, casc the two-chip one
TB        ?= single
ifeq ($(TB),casc)
OUT       ?= $(ROOT)/build/tb_casc_$(BUILD)
TB_TOP    := szb_tb_casc_top
TB_LIST   := dv/tb/tb_casc.f
else ifeq ($(TB),single)
OUT       ?= $(ROOT)/build/tb_$(BUILD)
TB_TOP    := szb_tb_top
TB_LIST   := dv/tb/tb.f
else
$(error TB must be single or casc)
endif

# Fail early when a file list of the top is missing
TOP_READY := $(shell cd $(ROOT) && test -f rtl/top/top.f && \
               for f in $$(sed -n 's/^-f //p' rtl/top/top.f); do test -f $$f || exit 0; done && echo yes)
DUT_FILES := -f rtl/top/top.f
DUT_NAME  := rtl/top/top.f

# Any other top, for testing the testbench itself
ifneq ($(DUT),)
DUT_FILES := -f rtl/pkg/pkg.f -f rtl/prim/prim.f $(DUT)
DUT_NAME  := $(DUT)
endif

# Synthesized reduced netlist for make gls, flattened into plain Verilog with
# the cell functions of the library, and the RAM macro models of dv/gls
ifneq ($(SZB_GLS_NETLIST),)
DUT_FILES := -f rtl/pkg/pkg.f -f dv/gls/gls.f $(SZB_GLS_NETLIST)
DUT_NAME  := $(SZB_GLS_NETLIST)
endif

ifeq ($(BUILD),reduced)
DEFINES   := +define+SZB_REDUCED
else ifeq ($(BUILD),full)
DEFINES   :=
else
$(error BUILD must be reduced or full)
endif

VERILATOR ?= verilator
BUILD_JOBS ?= 2
# Optimization of the largest generated files, see compile.mk. The files are
# not grouped, because a group would hide a large file from that rule.
OPT_LARGE ?= -O0
# Verilator's gate optimization took about 90% of the front end of the
# testbench build and left the generated code the same size, so the RTL
# builds go without it. A gate netlist keeps it, since it is made of gates.
# The option must follow -O2, which turns every optimization back on.
GATE_FLAGS := $(if $(SZB_GLS_NETLIST),,-fno-gate)
VFLAGS    := --binary --timing --assert -j $(BUILD_JOBS) --top-module $(TB_TOP) --output-groups 0 \
             --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style \
             --timescale 1ps/1ps -O2 $(GATE_FLAGS) --Mdir $(OUT)/obj -o ../szb_tb \
             -MAKEFLAGS "-f $(ROOT)/dv/tb/compile.mk OPT_LARGE=$(OPT_LARGE)"

SOURCES   := $(wildcard $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*/*.f $(ROOT)/dv/tb/*.sv) $(ROOT)/$(TB_LIST) \
             $(ROOT)/dv/tb/compile.mk \
             $(SZB_GLS_NETLIST) $(if $(SZB_GLS_NETLIST),$(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/gls/gls.f)))

.PHONY: all clean
all: $(OUT)/szb_tb

$(OUT)/szb_tb: $(SOURCES) $(OUT)/dut.txt
	@test "$(TOP_READY)" = yes -o -n "$(DUT)$(SZB_GLS_NETLIST)" || { echo "rtl/top/top.f or a file list it names is missing"; exit 1; }
	@echo "building the $(BUILD) $(TB) testbench against $(DUT_NAME)"
	@mkdir -p $(OUT)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(DEFINES) $(DUT_FILES) -f $(TB_LIST) \
	  2>&1 | tee $(OUT)/build.log; test $${PIPESTATUS[0]} -eq 0
	@echo "built $(OUT)/szb_tb"

# Rebuild when the choice of top or of verilator changes, the latter
# because the coverage wrapper of scripts/coverage.py instruments the build
VERILATOR_PATH := $(shell command -v $(VERILATOR))
$(OUT)/dut.txt: FORCE
	@mkdir -p $(OUT)
	@echo "$(TB) $(DUT_NAME) $(VERILATOR_PATH) $(OPT_LARGE) $(GATE_FLAGS)" | cmp -s - $@ || echo "$(TB) $(DUT_NAME) $(VERILATOR_PATH) $(OPT_LARGE) $(GATE_FLAGS)" > $@

FORCE:

clean:
	rm -rf $(OUT)
