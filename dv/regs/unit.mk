# Register file test

REGS_BUILD := $(BUILD)/regs
REGS_SOURCES := $(shell cat rtl/pgh_regs.f) dv/regs/tb_pgh_regs.sv

.PHONY: build-regs test-regs

$(REGS_BUILD)/Vtb_pgh_regs: $(REGS_SOURCES) rtl/pgh_regs.f rtl/pgh_assert.svh
	@mkdir -p $(REGS_BUILD)
	$(VERILATOR) $(VERILATOR_FLAGS) --timescale 1ns/1ps syn/verilator_waivers.vlt dv/regs/tb_waivers.vlt \
	  --top-module tb_pgh_regs --Mdir $(REGS_BUILD)/obj -o ../Vtb_pgh_regs $(REGS_SOURCES) \
	  > $(REGS_BUILD)/build.log 2>&1 || { cat $(REGS_BUILD)/build.log; exit 1; }

build-regs: $(REGS_BUILD)/Vtb_pgh_regs

test-regs: $(REGS_BUILD)/Vtb_pgh_regs
	@set -o pipefail; $(REGS_BUILD)/Vtb_pgh_regs 2>&1 | tee $(REGS_BUILD)/sim.log
	@grep -E '^[0-9]+ passed, 0 failed$$' $(REGS_BUILD)/sim.log > /dev/null

UNIT_TESTS += test-regs
