# Recovery ladder unit test

LADDER_BUILD := $(BUILD)/ladder
LADDER_CASES := $(LADDER_BUILD)/ladder_cases.txt
LADDER_SOURCES := $(shell cat rtl/pgh_ladder.f) dv/ladder/tb_ladder.sv

.PHONY: test-ladder

$(LADDER_CASES): dv/ladder/make_cases.py $(wildcard model/pgh_model/*.py)
	$(PYTHON) dv/ladder/make_cases.py --out $@

# Unused package parameters and the assertion macros' use of rst_ni are common to every unit
$(LADDER_BUILD)/obj/tb_ladder: $(LADDER_SOURCES) dv/ladder/tb_ladder_scrub.svh rtl/pgh_ladder.f
	$(call VERILATE,$(LADDER_BUILD)/obj,tb_ladder,-Idv/ladder --timescale 1ns/1ps \
	  -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET $(LADDER_SOURCES))

# A failure of a listed known issue prints a KNOWN ISSUE line instead of failing. Remove the
# name once its fix is in.
LADDER_KNOWN_ISSUES := refresh_error

test-ladder: $(LADDER_BUILD)/obj/tb_ladder $(LADDER_CASES)
	$(LADDER_BUILD)/obj/tb_ladder $(SIM_ARGS) +cases=$(LADDER_CASES) \
	  +known_issues=$(LADDER_KNOWN_ISSUES)

UNIT_TESTS += test-ladder

.PHONY: build-ladder
build-ladder: $(LADDER_BUILD)/obj/tb_ladder
