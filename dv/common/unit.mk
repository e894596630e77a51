# Shared wrapper tests

COMMON_BUILD := $(BUILD)/common
COMMON_TESTS := tb_pgh_ram tb_pgh_ram_macros tb_pgh_tmr_reg tb_pgh_fifo tb_pgh_rst_sync
COMMON_SOURCES_tb_pgh_ram := dv/common/pgh_ram_bench.sv dv/common/tb_pgh_ram.sv
COMMON_SOURCES_tb_pgh_ram_macros := +define+PGH_SRAM_MACROS dv/sram/pgh_sram_models.sv \
  dv/common/tb_pgh_ram_macros.sv
COMMON_SOURCES_tb_pgh_tmr_reg := dv/common/tb_pgh_tmr_reg.sv
COMMON_SOURCES_tb_pgh_fifo := dv/common/pgh_fifo_bench.sv dv/common/tb_pgh_fifo.sv
COMMON_SOURCES_tb_pgh_rst_sync := dv/common/tb_pgh_rst_sync.sv
$(foreach test,$(COMMON_TESTS),$(eval SIM_OPT_$(test) := -O0))

.PHONY: test-common
test-common: $(addprefix $(COMMON_BUILD)/,$(addsuffix /run.log,$(COMMON_TESTS)))
	@for test in $(COMMON_TESTS); do \
	  printf '%-18s %s\n' "$$test" "$$(tail -n 1 $(COMMON_BUILD)/$$test/result.txt)"; \
	done

# Build one testbench
$(COMMON_BUILD)/%/sim: $(shell cat rtl/pgh_common.f) rtl/pgh_assert.svh dv/common/*.sv dv/sram/*.sv dv/common/tb_waivers.vlt syn/verilator_waivers.vlt
	$(call VERILATE,$(COMMON_BUILD)/$*/obj,$*,syn/verilator_waivers.vlt dv/common/tb_waivers.vlt \
	  -f rtl/pgh_common.f $(COMMON_SOURCES_$*))
	@ln -sf obj/$* $@

.PRECIOUS: $(COMMON_BUILD)/%/sim
.PHONY: build-common
build-common: $(addprefix $(COMMON_BUILD)/,$(addsuffix /sim,$(COMMON_TESTS)))

# Run one testbench; the log keeps the pass/fail line
$(COMMON_BUILD)/%/run.log: $(COMMON_BUILD)/%/sim
	@echo "== $*: running"
	@set -o pipefail; $< $(SIM_ARGS) 2>&1 | tee $(COMMON_BUILD)/$*/sim.log
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(COMMON_BUILD)/$*/sim.log > $(COMMON_BUILD)/$*/result.txt \
	  || { echo "$*: no result line"; exit 1; }
	@grep -q ' 0 failed$$' $(COMMON_BUILD)/$*/result.txt
	@cp $(COMMON_BUILD)/$*/sim.log $@

UNIT_TESTS += test-common
