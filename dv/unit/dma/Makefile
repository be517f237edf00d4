# DMA unit test

include ../build.mk

ROOT := ../../..
BUILD := build/dma
SOURCES := -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/dma/dma.f
VERILATOR_FLAGS := $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -CFLAGS -O0 -j 2 -Wno-fatal -Wno-lint -Wno-style \
	-Wno-SYNCASYNCNET --top-module tb_szb_dma
FETCH_FLAGS := $(subst tb_szb_dma,tb_szb_dma_fetch,$(VERILATOR_FLAGS))

.PHONY: test test_full test_reduced test_fetch test_fetch_full test_fetch_reduced lint clean

test: test_full test_reduced

test_full:
	@echo "dma: building full configuration"
	@cd $(ROOT) && mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) --Mdir $(BUILD)/full \
		$(SOURCES) dv/unit/dma/tb_szb_dma.sv > $(BUILD)/full_build.log 2>&1 \
		|| (tail -30 $(BUILD)/full_build.log; exit 1)
	@echo "dma: running full configuration"
	cd $(ROOT) && $(BUILD)/full/Vtb_szb_dma | tee $(BUILD)/full_run.log
	@cd $(ROOT) && grep -q "^dma: PASS" $(BUILD)/full_run.log

test_reduced:
	@echo "dma: building reduced configuration"
	@cd $(ROOT) && mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) -DSZB_REDUCED --Mdir $(BUILD)/reduced \
		$(SOURCES) dv/unit/dma/tb_szb_dma.sv > $(BUILD)/reduced_build.log 2>&1 \
		|| (tail -30 $(BUILD)/reduced_build.log; exit 1)
	@echo "dma: running reduced configuration"
	cd $(ROOT) && $(BUILD)/reduced/Vtb_szb_dma | tee $(BUILD)/reduced_run.log
	@cd $(ROOT) && grep -q "^dma: PASS" $(BUILD)/reduced_run.log

test_fetch: test_fetch_full test_fetch_reduced

test_fetch_full:
	@echo "dma_fetch: building full configuration"
	@cd $(ROOT) && mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(FETCH_FLAGS) --Mdir $(BUILD)/fetch_full \
		$(SOURCES) dv/unit/dma/tb_szb_dma_fetch.sv > $(BUILD)/fetch_full_build.log 2>&1 \
		|| (tail -30 $(BUILD)/fetch_full_build.log; exit 1)
	@echo "dma_fetch: running full configuration"
	cd $(ROOT) && $(BUILD)/fetch_full/Vtb_szb_dma_fetch | tee $(BUILD)/fetch_full_run.log
	@cd $(ROOT) && grep -q "^dma_fetch: PASS" $(BUILD)/fetch_full_run.log

test_fetch_reduced:
	@echo "dma_fetch: building reduced configuration"
	@cd $(ROOT) && mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(FETCH_FLAGS) -DSZB_REDUCED --Mdir $(BUILD)/fetch_reduced \
		$(SOURCES) dv/unit/dma/tb_szb_dma_fetch.sv > $(BUILD)/fetch_reduced_build.log 2>&1 \
		|| (tail -30 $(BUILD)/fetch_reduced_build.log; exit 1)
	@echo "dma_fetch: running reduced configuration"
	cd $(ROOT) && $(BUILD)/fetch_reduced/Vtb_szb_dma_fetch | tee $(BUILD)/fetch_reduced_run.log
	@cd $(ROOT) && grep -q "^dma_fetch: PASS" $(BUILD)/fetch_reduced_run.log

lint:
	cd $(ROOT) && verilator --lint-only -Wall -Wno-SYNCASYNCNET $(SOURCES) --top-module szb_dma
	cd $(ROOT) && slang --quiet $(SOURCES) --top szb_dma

clean:
	cd $(ROOT) && rm -rf $(BUILD)/full $(BUILD)/reduced $(BUILD)/fetch_full $(BUILD)/fetch_reduced
