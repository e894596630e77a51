# Safety unit test

SAFE_BUILD := $(BUILD)/safe
SAFE_SOURCES := $(shell cat rtl/pgh_safe.f) dv/safe/tb_pgh_safe.sv

.PHONY: build-safe test-safe

$(SAFE_BUILD)/obj/tb_pgh_safe: $(SAFE_SOURCES) rtl/pgh_safe.f rtl/pgh_assert.svh dv/safe/tb_waivers.vlt
	$(call VERILATE,$(SAFE_BUILD)/obj,tb_pgh_safe,--timescale 1ns/1ps syn/verilator_waivers.vlt \
	  dv/safe/tb_waivers.vlt $(SAFE_SOURCES))

build-safe: $(SAFE_BUILD)/obj/tb_pgh_safe

test-safe: $(SAFE_BUILD)/obj/tb_pgh_safe
	@set -o pipefail; $(SAFE_BUILD)/obj/tb_pgh_safe $(SIM_ARGS) 2>&1 | tee $(SAFE_BUILD)/sim.log
	@grep -E '^[0-9]+ passed, 0 failed$$' $(SAFE_BUILD)/sim.log > /dev/null

UNIT_TESTS += test-safe
