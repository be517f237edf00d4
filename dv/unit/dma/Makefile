# DMA unit test

include ../build.mk

ROOT := ../../..
BUILD := build/dma
SOURCES := -f rtl/pkg/pkg.f -f rtl/prim/prim.f -f rtl/dma/dma.f
VERILATOR_FLAGS := $(UNIT_OUTPUT) +incdir+dv/unit --binary --timing --assert -CFLAGS -O0 -j 2 -Wno-fatal -Wno-lint -Wno-style \
	-Wno-SYNCASYNCNET --top-module tb_szb_dma
FETCH_FLAGS := $(subst tb_szb_dma,tb_szb_dma_fetch,$(VERILATOR_FLAGS))
CASES_FLAGS := $(subst tb_szb_dma,tb_szb_dma_cases,$(VERILATOR_FLAGS))
CASES := handback_beside_publish handback_at_restart handback_at_halt restart_meets_restart \
	done_after_restart table_error_desc_owed table_full_stall four_handbacks \
	handback_in_flight_at_restart handback_at_drain handback_at_reset restart_storm
# Lines and ring registers across a restart
RESTART_CASES := old_line_after_restart old_line_after_halt ring_moved_while_disabled

.PHONY: test test_full test_reduced test_fetch test_fetch_full test_fetch_reduced test_cases \
	test_cases_full test_cases_reduced test_restart test_restart_full test_restart_reduced lint clean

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

test_cases: test_cases_full test_cases_reduced

test_restart: test_restart_full test_restart_reduced

test_cases_full test_cases_reduced: CASE_LIST := $(CASES) $(RESTART_CASES)
test_restart_full test_restart_reduced: CASE_LIST := $(RESTART_CASES)
test_cases_full test_restart_full: CONFIG := full
test_cases_reduced test_restart_reduced: CONFIG := reduced

# Build once per configuration, run every case of the list and fail if any case failed
test_cases_full test_cases_reduced test_restart_full test_restart_reduced:
	@echo "dma_cases: building $(CONFIG) configuration"
	@cd $(ROOT) && mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(CASES_FLAGS) $(if $(filter reduced,$(CONFIG)),-DSZB_REDUCED) \
		--Mdir $(BUILD)/cases_$(CONFIG) $(SOURCES) dv/unit/dma/tb_szb_dma_cases.sv \
		> $(BUILD)/cases_$(CONFIG)_build.log 2>&1 \
		|| (tail -30 $(BUILD)/cases_$(CONFIG)_build.log; exit 1)
	@cd $(ROOT) && failed=""; for name in $(CASE_LIST); do \
		echo "dma_cases: running $$name, $(CONFIG) configuration"; \
		$(BUILD)/cases_$(CONFIG)/Vtb_szb_dma_cases +case=$$name \
			> $(BUILD)/cases_$(CONFIG)_$$name.log 2>&1; \
		grep "ERROR\|FAIL\|PASS" $(BUILD)/cases_$(CONFIG)_$$name.log | head -12; \
		grep -q "^dma_cases: PASS" $(BUILD)/cases_$(CONFIG)_$$name.log \
			|| failed="$$failed $$name"; \
	done; \
	if [ -n "$$failed" ]; then echo "dma_cases: FAIL in $(CONFIG) configuration:$$failed"; \
		exit 1; fi; \
	echo "dma_cases: PASS, every case of the list in $(CONFIG) configuration"

lint:
	cd $(ROOT) && verilator --lint-only -Wall -Wno-SYNCASYNCNET $(SOURCES) --top-module szb_dma
	cd $(ROOT) && slang --quiet $(SOURCES) --top szb_dma

clean:
	cd $(ROOT) && rm -rf $(BUILD)/full $(BUILD)/reduced $(BUILD)/fetch_full $(BUILD)/fetch_reduced \
		$(BUILD)/cases_full $(BUILD)/cases_reduced
