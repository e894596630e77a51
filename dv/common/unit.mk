# Shared wrapper tests

COMMON_BUILD := $(BUILD)/common
COMMON_TESTS := tb_pgh_ram tb_pgh_ram_macros tb_pgh_tmr_reg tb_pgh_fifo tb_pgh_rst_sync
COMMON_SOURCES_tb_pgh_ram := dv/common/pgh_ram_bench.sv dv/common/tb_pgh_ram.sv
COMMON_SOURCES_tb_pgh_ram_macros := +define+PGH_SRAM_MACROS dv/sram/pgh_sram_models.sv \
  dv/common/tb_pgh_ram_macros.sv
COMMON_SOURCES_tb_pgh_tmr_reg := dv/common/tb_pgh_tmr_reg.sv
COMMON_SOURCES_tb_pgh_fifo := dv/common/pgh_fifo_bench.sv dv/common/tb_pgh_fifo.sv
COMMON_SOURCES_tb_pgh_rst_sync := dv/common/tb_pgh_rst_sync.sv

.PHONY: test-common
test-common: $(addprefix $(COMMON_BUILD)/,$(addsuffix /run.log,$(COMMON_TESTS)))
	@for test in $(COMMON_TESTS); do \
	  printf '%-18s %s\n' "$$test" "$$(tail -n 1 $(COMMON_BUILD)/$$test/result.txt)"; \
	done

# Build and run one testbench; the log keeps the pass/fail line
$(COMMON_BUILD)/%/run.log: $(shell cat rtl/pgh_common.f) rtl/pgh_assert.svh dv/common/*.sv dv/sram/*.sv dv/common/tb_waivers.vlt syn/verilator_waivers.vlt
	@echo "== $*: building"
	@mkdir -p $(COMMON_BUILD)/$*
	$(VERILATOR) $(VERILATOR_FLAGS) syn/verilator_waivers.vlt dv/common/tb_waivers.vlt \
	  -f rtl/pgh_common.f $(COMMON_SOURCES_$*) --top-module $* \
	  --Mdir $(COMMON_BUILD)/$* -o $* > $(COMMON_BUILD)/$*/build.log 2>&1 \
	  || { cat $(COMMON_BUILD)/$*/build.log; exit 1; }
	@echo "== $*: running"
	@set -o pipefail; $(COMMON_BUILD)/$*/$* 2>&1 | tee $(COMMON_BUILD)/$*/sim.log
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(COMMON_BUILD)/$*/sim.log > $(COMMON_BUILD)/$*/result.txt \
	  || { echo "$*: no result line"; exit 1; }
	@grep -q ' 0 failed$$' $(COMMON_BUILD)/$*/result.txt
	@cp $(COMMON_BUILD)/$*/sim.log $@

UNIT_TESTS += test-common
