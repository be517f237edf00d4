# Configuration unit test

HERE := $(dir $(lastword $(MAKEFILE_LIST)))
ROOT ?= $(abspath $(HERE)/../../..)
include $(ROOT)/dv/unit/build.mk
BUILD ?= $(ROOT)/build/cfg
VALID ?= real

ifeq ($(VALID),real)
VALID_FILES = -f rtl/valid/valid.f
else
VALID_FILES = dv/unit/cfg/szb_valid_test_double.sv
endif

SOURCES = -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/cfg/cfg.f $(VALID_FILES) dv/unit/cfg/tb_cfg.sv
VFLAGS = $(UNIT_OUTPUT) -Idv/unit -Idv/unit/cfg --binary --timing --assert -CFLAGS -O0 -Wno-fatal -Wno-DECLFILENAME \
	-Wno-WIDTH -Wno-UNUSED -O2 --x-assign unique --x-initial unique -j 2

.PHONY: test test-full test-reduced test-commit test-seq test-seq-commit test-casc test-leaf-duty lint clean

test: test-full test-reduced test-commit test-seq test-seq-commit test-casc test-leaf-duty

test-full:
	cd $(ROOT) && verilator $(VFLAGS) $(SOURCES) --top-module tb_cfg \
		--Mdir $(BUILD)/full_$(VALID) -o tb_cfg
	$(BUILD)/full_$(VALID)/tb_cfg +verilator+seed+1 +verilator+rand+reset+2

test-reduced:
	cd $(ROOT) && verilator $(VFLAGS) -DCFG_REDUCED $(SOURCES) --top-module tb_cfg \
		--Mdir $(BUILD)/reduced_$(VALID) -o tb_cfg
	$(BUILD)/reduced_$(VALID)/tb_cfg +verilator+seed+1 +verilator+rand+reset+2

test-commit:
	mkdir -p $(BUILD)/commit
	cd $(ROOT) && verilator $(VFLAGS) -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/cfg/cfg.f \
		dv/unit/cfg/tb_cfg_commit.sv --top-module tb_cfg_commit --Mdir $(BUILD)/commit -o tb_cfg_commit
	$(BUILD)/commit/tb_cfg_commit

test-seq:
	mkdir -p $(BUILD)/seq
	cd $(ROOT) && verilator $(VFLAGS) -f rtl/pkg/pkg.f -f rtl/seq/seq.f dv/unit/cfg/tb_seq.sv \
		--top-module tb_seq --Mdir $(BUILD)/seq -o tb_seq
	$(BUILD)/seq/tb_seq

test-seq-commit:
	mkdir -p $(BUILD)/seq_commit
	cd $(ROOT) && verilator $(VFLAGS) -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/cfg/cfg.f \
		-f rtl/seq/seq.f dv/unit/cfg/tb_seq_commit.sv --top-module tb_seq_commit \
		--Mdir $(BUILD)/seq_commit -o tb_seq_commit
	$(BUILD)/seq_commit/tb_seq_commit

# Cascade control with the validator test double, which passes any image with good CRCs
test-casc:
	mkdir -p $(BUILD)/casc
	cd $(ROOT) && verilator $(VFLAGS) -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/cfg/cfg.f \
		-f rtl/seq/seq.f dv/unit/cfg/szb_valid_test_double.sv dv/unit/cfg/tb_casc.sv \
		--top-module tb_casc --Mdir $(BUILD)/casc -o tb_casc
	$(BUILD)/casc/tb_casc +verilator+seed+1 +verilator+rand+reset+2

# Duty check of a running leaf at every boundary, the commit logic alone
test-leaf-duty:
	mkdir -p $(BUILD)/leaf_duty
	cd $(ROOT) && verilator $(VFLAGS) -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/cfg/cfg.f \
		dv/unit/cfg/tb_leaf_duty.sv --top-module tb_leaf_duty --Mdir $(BUILD)/leaf_duty -o tb_leaf_duty
	$(BUILD)/leaf_duty/tb_leaf_duty

# Lint the unit in both builds; the reduced build is linted through a renamed copy
lint:
	mkdir -p $(BUILD)
	sed -e 's/^module szb_cfg$$/module szb_cfg_reduced/' -e 's/Cfg = SzbCfgFull,/Cfg = SzbCfgReduced,/' \
		$(ROOT)/rtl/cfg/szb_cfg.sv > $(BUILD)/szb_cfg_reduced.sv
	cd $(ROOT) && verilator --lint-only -Wall -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/cfg/cfg.f \
		$(VALID_FILES) --top-module szb_cfg
	cd $(ROOT) && verilator --lint-only -Wall -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/cfg/cfg.f \
		$(VALID_FILES) $(BUILD)/szb_cfg_reduced.sv --top-module szb_cfg_reduced
	cd $(ROOT) && slang -q -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/cfg/cfg.f $(VALID_FILES) \
		--top szb_cfg

clean:
	rm -rf $(BUILD)
