# Matching quality at the top level

MATCH_TOP_BUILD := $(BUILD)/match_top
MATCH_TOP_TESTS := throughput8 random1 mix1 isolation_mask

.PHONY: build-match-top match-top

build-match-top: $(MATCH_TOP_BUILD)/obj/tb_pgh_top

# Build the top testbench with the monitor bound to the matcher core
# This file is read before dv/top/unit.mk, so its variables are used in recipes only.
$(MATCH_TOP_BUILD)/obj/tb_pgh_top: rtl/pgh_top.f $(shell cat rtl/pgh_top.f 2>/dev/null) \
  rtl/pgh_assert.svh $(wildcard dv/top/*.sv) $(wildcard dv/top/*.svh) $(wildcard dv/top/*.vlt) \
  syn/verilator_waivers.vlt dv/match_top/pgh_match_monitor.sv dv/top/tb_upset_dpi.cpp
	$(call VERILATE,$(MATCH_TOP_BUILD)/obj,tb_pgh_top,$(TOP_VERILATOR_ARGS) dv/match_top/pgh_match_monitor.sv)

# Run the scenarios side by side, then judge every slot file
match-top: build-match-top
	@$(MAKE) --no-print-directory $(addprefix $(TOP_VECTORS)/,$(addsuffix .txt,$(MATCH_TOP_TESTS)))
	@mkdir -p $(MATCH_TOP_BUILD)/runs
	@rm -f $(addprefix $(MATCH_TOP_BUILD)/runs/,$(addsuffix .slots,$(MATCH_TOP_TESTS)))
	@for test in $(MATCH_TOP_TESTS); do \
	  { $(MATCH_TOP_BUILD)/obj/tb_pgh_top $(SIM_ARGS) +dir=$(TOP_VECTORS) +tests=$$test \
	    +match_slots=$(MATCH_TOP_BUILD)/runs/$$test.slots 2>&1 \
	    | tee $(MATCH_TOP_BUILD)/runs/$$test.log | sed "s/^/[$$test] /"; } & \
	done; wait
	@failed=0; \
	for test in $(MATCH_TOP_TESTS); do \
	  if ! $(call TOP_RESULT,$(MATCH_TOP_BUILD)/runs/$$test.log); then \
	    echo "$$test: top-level run failed"; failed=$$((failed + 1)); fi; \
	  monitors=$$(grep -c 'writing decision slots' $(MATCH_TOP_BUILD)/runs/$$test.log); \
	  if [ "$$monitors" != 1 ]; then \
	    echo "$$test: $$monitors matcher monitors, expected 1"; failed=$$((failed + 1)); fi; \
	done; \
	$(PYTHON) model/judge_top_matching.py \
	  $(foreach test,$(MATCH_TOP_TESTS),$(test)=$(MATCH_TOP_BUILD)/runs/$(test).slots) \
	  || failed=$$((failed + 1)); \
	$(PYTHON) dv/match_top/count_wraps.py \
	  $(foreach test,$(MATCH_TOP_TESTS),$(test)=$(MATCH_TOP_BUILD)/runs/$(test).slots) \
	  || failed=$$((failed + 1)); \
	if [ $$failed -ne 0 ]; then echo "match-top: $$failed steps failed"; fi; \
	[ $$failed -eq 0 ]
