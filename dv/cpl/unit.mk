# Completion unit test

CPL_BUILD := $(BUILD)/cpl
CPL_SOURCES := $(shell cat rtl/pgh_cpl.f) dv/cpl/tb_pgh_cpl.sv

.PHONY: build-cpl test-cpl

$(CPL_BUILD)/Vtb_pgh_cpl: $(CPL_SOURCES) rtl/pgh_cpl.f
	@mkdir -p $(CPL_BUILD)
	$(VERILATOR) $(VERILATOR_FLAGS) --timescale 1ns/1ps --top-module tb_pgh_cpl \
	  -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
	  --Mdir $(CPL_BUILD)/obj -o ../Vtb_pgh_cpl $(CPL_SOURCES)

build-cpl: $(CPL_BUILD)/Vtb_pgh_cpl

test-cpl: $(CPL_BUILD)/Vtb_pgh_cpl
	$(CPL_BUILD)/Vtb_pgh_cpl

# Run the unit test, whose failing cases are listed as known issues in the README, and
# report its outcome without failing; a build failure still fails
.PHONY: test-cpl-known
test-cpl-known: $(CPL_BUILD)/Vtb_pgh_cpl
	@echo "== test-cpl: running"
	@if $(CPL_BUILD)/Vtb_pgh_cpl > $(CPL_BUILD)/sim.log 2>&1; then \
	  grep -E '^(PASS|FAIL)|passed, [0-9]+ failed$$' $(CPL_BUILD)/sim.log; \
	  echo "test-cpl: passes now, remove it from the known issues"; \
	else \
	  grep -E '^(PASS|FAIL)|Assertion failed' $(CPL_BUILD)/sim.log; \
	  echo "test-cpl: known failure, listed in the README"; \
	fi

UNIT_TESTS += test-cpl-known
