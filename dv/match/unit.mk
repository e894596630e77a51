# Matcher unit tests

MATCH_BUILD := $(BUILD)/match
MATCH_SOURCES := $(shell cat rtl/pgh_match.f)
MATCH_VECTORS := $(MATCH_BUILD)/match_core_cases.txt $(MATCH_BUILD)/match_slot_cases.txt \
  $(MATCH_BUILD)/match_slot_asymmetric_cases.txt $(MATCH_BUILD)/match_slot_rules_cases.txt \
  $(MATCH_BUILD)/match_core_small_cases.txt
MATCH_SMALL_VECTORS := $(MATCH_BUILD)/small/match_slot_cases.txt \
  $(MATCH_BUILD)/small/match_slot_asymmetric_cases.txt
MATCH_CORE_COUNT ?= 100000
MATCH_LINT_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET

.PHONY: test-match lint-match

UNIT_TESTS += test-match

# The core testbenches bind the pass cover points into the core
$(MATCH_BUILD)/core/tb: $(MATCH_SOURCES) dv/match/tb_pgh_match_core.sv dv/match/pgh_match_pass_cover.sv
	$(call VERILATE,$(MATCH_BUILD)/core/obj,tb_pgh_match_core,$(MATCH_LINT_WAIVERS) $(MATCH_SOURCES) \
	  dv/match/tb_pgh_match_core.sv dv/match/pgh_match_pass_cover.sv)
	@ln -sf obj/tb_pgh_match_core $@

# The same core at three channels and two engines, where the channel wrap is not a power of two
$(MATCH_BUILD)/core_small/tb: $(MATCH_SOURCES) dv/match/tb_pgh_match_core.sv dv/match/pgh_match_pass_cover.sv
	$(call VERILATE,$(MATCH_BUILD)/core_small/obj,tb_pgh_match_core,$(MATCH_LINT_WAIVERS) \
	  -GChannels=3 -GEngines=2 $(MATCH_SOURCES) dv/match/tb_pgh_match_core.sv \
	  dv/match/pgh_match_pass_cover.sv)
	@ln -sf obj/tb_pgh_match_core $@

# The slot testbench writes register copies as upsets would
$(MATCH_BUILD)/slot/tb: $(MATCH_SOURCES) dv/match/tb_pgh_match.sv
	$(call VERILATE,$(MATCH_BUILD)/slot/obj,tb_pgh_match,$(MATCH_LINT_WAIVERS) -Wno-MULTIDRIVEN \
	  $(MATCH_SOURCES) dv/match/tb_pgh_match.sv)
	@ln -sf obj/tb_pgh_match $@

# The slot testbench again at two partitions, the partition count of the layout run
$(MATCH_BUILD)/slot_small/tb: $(MATCH_SOURCES) dv/match/tb_pgh_match.sv
	$(call VERILATE,$(MATCH_BUILD)/slot_small/obj,tb_pgh_match,$(MATCH_LINT_WAIVERS) -Wno-MULTIDRIVEN \
	  -GPartitions=2 $(MATCH_SOURCES) dv/match/tb_pgh_match.sv)
	@ln -sf obj/tb_pgh_match $@

$(MATCH_VECTORS) &: model/write_match_vectors.py $(wildcard model/pgh_model/*.py)
	mkdir -p $(MATCH_BUILD)
	$(PYTHON) model/write_match_vectors.py --count $(MATCH_CORE_COUNT) --out $(MATCH_BUILD)

$(MATCH_SMALL_VECTORS) &: model/write_match_vectors.py $(wildcard model/pgh_model/*.py)
	mkdir -p $(MATCH_BUILD)/small
	$(PYTHON) model/write_match_vectors.py --partitions 2 --out $(MATCH_BUILD)/small

$(MATCH_BUILD)/match_directed_cases.txt: dv/tests/cases/match_directed.txt dv/match/expect_directed.py $(wildcard model/pgh_model/*.py)
	mkdir -p $(MATCH_BUILD)
	$(PYTHON) dv/match/expect_directed.py $< $@

test-match: $(MATCH_BUILD)/core/tb $(MATCH_BUILD)/core_small/tb $(MATCH_BUILD)/slot/tb \
  $(MATCH_BUILD)/slot_small/tb $(MATCH_VECTORS) $(MATCH_SMALL_VECTORS) \
  $(MATCH_BUILD)/match_directed_cases.txt
	@echo "matcher core: random cases"
	$(MATCH_BUILD)/core/tb $(SIM_ARGS) +cases=$(MATCH_BUILD)/match_core_cases.txt \
	  +results=$(MATCH_BUILD)/match_core_results.txt
	$(PYTHON) model/judge_matching.py $(MATCH_BUILD)/match_core_cases.txt \
	  $(MATCH_BUILD)/match_core_results.txt
	@echo "matcher core: directed cases"
	$(MATCH_BUILD)/core/tb $(SIM_ARGS) +cases=$(MATCH_BUILD)/match_directed_cases.txt \
	  +results=$(MATCH_BUILD)/match_directed_results.txt
	$(PYTHON) model/judge_matching.py $(MATCH_BUILD)/match_directed_cases.txt \
	  $(MATCH_BUILD)/match_directed_results.txt
	@echo "matcher core: random cases at three channels and two engines"
	$(MATCH_BUILD)/core_small/tb $(SIM_ARGS) +cases=$(MATCH_BUILD)/match_core_small_cases.txt \
	  +results=$(MATCH_BUILD)/match_core_small_results.txt
	@echo "matcher: slot-level run"
	$(MATCH_BUILD)/slot/tb $(SIM_ARGS) +slots=$(MATCH_BUILD)/match_slot_cases.txt \
	  +asymmetric=$(MATCH_BUILD)/match_slot_asymmetric_cases.txt \
	  +rules=$(MATCH_BUILD)/match_slot_rules_cases.txt
	@echo "matcher: slot-level run at two partitions"
	$(MATCH_BUILD)/slot_small/tb $(SIM_ARGS) +slots=$(MATCH_BUILD)/small/match_slot_cases.txt \
	  +asymmetric=$(MATCH_BUILD)/small/match_slot_asymmetric_cases.txt

lint-match:
	$(VERILATOR) --lint-only -Wall $(MATCH_LINT_WAIVERS) -Irtl $(MATCH_SOURCES) --top-module pgh_match
	slang -Irtl $(MATCH_SOURCES) --top pgh_match

.PHONY: build-match
build-match: $(MATCH_BUILD)/core/tb $(MATCH_BUILD)/core_small/tb $(MATCH_BUILD)/slot/tb \
  $(MATCH_BUILD)/slot_small/tb
