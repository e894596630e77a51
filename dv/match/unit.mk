# Matcher unit tests

MATCH_BUILD := $(BUILD)/match
MATCH_SOURCES := $(shell cat rtl/pgh_match.f)
MATCH_VECTORS := $(MATCH_BUILD)/match_core_cases.txt $(MATCH_BUILD)/match_slot_cases.txt \
  $(MATCH_BUILD)/match_slot_asymmetric_cases.txt $(MATCH_BUILD)/match_slot_rules_cases.txt
MATCH_CORE_COUNT ?= 100000
MATCH_LINT_WAIVERS := -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET

.PHONY: test-match lint-match

UNIT_TESTS += test-match

$(MATCH_BUILD)/core/tb: $(MATCH_SOURCES) dv/match/tb_pgh_match_core.sv
	mkdir -p $(MATCH_BUILD)/core
	$(VERILATOR) $(VERILATOR_FLAGS) $(MATCH_LINT_WAIVERS) $(MATCH_SOURCES) \
	  dv/match/tb_pgh_match_core.sv --top-module tb_pgh_match_core \
	  -Mdir $(MATCH_BUILD)/core -o tb

$(MATCH_BUILD)/slot/tb: $(MATCH_SOURCES) dv/match/tb_pgh_match.sv
	mkdir -p $(MATCH_BUILD)/slot
	$(VERILATOR) $(VERILATOR_FLAGS) $(MATCH_LINT_WAIVERS) $(MATCH_SOURCES) \
	  dv/match/tb_pgh_match.sv --top-module tb_pgh_match \
	  -Mdir $(MATCH_BUILD)/slot -o tb

$(MATCH_VECTORS) &: model/write_match_vectors.py $(wildcard model/pgh_model/*.py)
	mkdir -p $(MATCH_BUILD)
	$(PYTHON) model/write_match_vectors.py --count $(MATCH_CORE_COUNT) --out $(MATCH_BUILD)

$(MATCH_BUILD)/match_directed_cases.txt: dv/tests/cases/match_directed.txt dv/match/expect_directed.py $(wildcard model/pgh_model/*.py)
	mkdir -p $(MATCH_BUILD)
	$(PYTHON) dv/match/expect_directed.py $< $@

test-match: $(MATCH_BUILD)/core/tb $(MATCH_BUILD)/slot/tb $(MATCH_VECTORS) $(MATCH_BUILD)/match_directed_cases.txt
	@echo "matcher core: random cases"
	$(MATCH_BUILD)/core/tb +cases=$(MATCH_BUILD)/match_core_cases.txt \
	  +results=$(MATCH_BUILD)/match_core_results.txt
	$(PYTHON) model/judge_matching.py $(MATCH_BUILD)/match_core_cases.txt \
	  $(MATCH_BUILD)/match_core_results.txt
	@echo "matcher core: directed cases"
	$(MATCH_BUILD)/core/tb +cases=$(MATCH_BUILD)/match_directed_cases.txt \
	  +results=$(MATCH_BUILD)/match_directed_results.txt
	$(PYTHON) model/judge_matching.py $(MATCH_BUILD)/match_directed_cases.txt \
	  $(MATCH_BUILD)/match_directed_results.txt
	@echo "matcher: slot-level run"
	$(MATCH_BUILD)/slot/tb +slots=$(MATCH_BUILD)/match_slot_cases.txt \
	  +asymmetric=$(MATCH_BUILD)/match_slot_asymmetric_cases.txt \
	  +rules=$(MATCH_BUILD)/match_slot_rules_cases.txt

lint-match:
	$(VERILATOR) --lint-only -Wall $(MATCH_LINT_WAIVERS) -Irtl $(MATCH_SOURCES) --top-module pgh_match
	slang -Irtl $(MATCH_SOURCES) --top pgh_match

.PHONY: build-match
build-match: $(MATCH_BUILD)/core/tb $(MATCH_BUILD)/slot/tb
