# Register file test

REGS_BUILD := $(BUILD)/regs
REGS_SOURCES := $(shell cat rtl/pgh_regs.f) dv/regs/tb_pgh_regs.sv
SIM_OPT_tb_pgh_regs := -O0

.PHONY: build-regs test-regs

$(REGS_BUILD)/obj/tb_pgh_regs: $(REGS_SOURCES) rtl/pgh_regs.f rtl/pgh_assert.svh
	$(call VERILATE,$(REGS_BUILD)/obj,tb_pgh_regs,--timescale 1ns/1ps syn/verilator_waivers.vlt \
	  dv/regs/tb_waivers.vlt $(REGS_SOURCES))

build-regs: $(REGS_BUILD)/obj/tb_pgh_regs

test-regs: $(REGS_BUILD)/obj/tb_pgh_regs
	@set -o pipefail; $(REGS_BUILD)/obj/tb_pgh_regs $(SIM_ARGS) 2>&1 | tee $(REGS_BUILD)/sim.log
	@grep -E '^[0-9]+ passed, 0 failed$$' $(REGS_BUILD)/sim.log > /dev/null

UNIT_TESTS += test-regs
