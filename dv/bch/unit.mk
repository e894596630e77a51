# BCH decoder and arbiter tests

BCH_BUILD := $(BUILD)/bch
BCH_TESTS := tb_pgh_bch tb_pgh_bch_arb
BCH_CASES := $(BCH_BUILD)/bch_cases.txt
SIM_OPT_tb_pgh_bch := -O0
SIM_OPT_tb_pgh_bch_arb := -O0

.PHONY: test-bch
test-bch: $(addprefix $(BCH_BUILD)/,$(addsuffix /run.log,$(BCH_TESTS)))
	@for test in $(BCH_TESTS); do \
	  printf '%-16s %s\n' "$$test" "$$(tail -n 1 $(BCH_BUILD)/$$test/result.txt)"; \
	done

# Write the cases from the model
$(BCH_CASES): model/write_bch_vectors.py $(wildcard model/pgh_model/*.py)
	@mkdir -p $(BCH_BUILD)
	$(PYTHON) model/write_bch_vectors.py --quick --out $@

# Build one testbench
$(BCH_BUILD)/%/sim: $(shell cat rtl/pgh_bch.f) rtl/pgh_assert.svh dv/bch/*.sv dv/bch/tb_waivers.vlt syn/verilator_waivers.vlt
	$(call VERILATE,$(BCH_BUILD)/$*/obj,$*,syn/verilator_waivers.vlt dv/bch/tb_waivers.vlt \
	  -f rtl/pgh_bch.f dv/bch/bch_cases_pkg.sv dv/bch/$*.sv)
	@ln -sf obj/$* $@

.PRECIOUS: $(BCH_BUILD)/%/sim
.PHONY: build-bch
build-bch: $(addprefix $(BCH_BUILD)/,$(addsuffix /sim,$(BCH_TESTS)))

# Run one testbench; the log keeps the pass/fail line
$(BCH_BUILD)/%/run.log: $(BCH_BUILD)/%/sim $(BCH_CASES)
	@echo "== $*: running"
	@set -o pipefail; $(BCH_BUILD)/$*/sim $(SIM_ARGS) +cases=$(BCH_CASES) 2>&1 | tee $(BCH_BUILD)/$*/sim.log
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BCH_BUILD)/$*/sim.log > $(BCH_BUILD)/$*/result.txt \
	  || { echo "$*: no result line"; exit 1; }
	@grep -q ' 0 failed$$' $(BCH_BUILD)/$*/result.txt
	@cp $(BCH_BUILD)/$*/sim.log $@

UNIT_TESTS += test-bch
