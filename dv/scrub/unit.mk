# Scrub unit test

SCRUB_BUILD := $(BUILD)/scrub
SCRUB_CASES := $(SCRUB_BUILD)/cases.txt
SCRUB_SOURCES := $(shell cat rtl/pgh_scrub.f) rtl/pgh_regs_apply.sv dv/scrub/tb_pgh_scrub.sv

.PHONY: test-scrub build-scrub

$(SCRUB_CASES): dv/scrub/make_cases.py $(wildcard model/pgh_model/*.py)
	$(PYTHON) dv/scrub/make_cases.py --out $@

# Unused package parameters and the assertion macros' use of rst_ni are common to every unit
$(SCRUB_BUILD)/Vtb_pgh_scrub: $(SCRUB_SOURCES) rtl/pgh_scrub.f
	mkdir -p $(SCRUB_BUILD)
	$(VERILATOR) $(VERILATOR_FLAGS) --top-module tb_pgh_scrub --timescale 1ns/1ps \
	  -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET -Wno-UNUSEDSIGNAL \
	  --Mdir $(SCRUB_BUILD)/obj -o ../Vtb_pgh_scrub $(SCRUB_SOURCES) > $(SCRUB_BUILD)/build.log 2>&1 \
	  || { cat $(SCRUB_BUILD)/build.log; exit 1; }

build-scrub: $(SCRUB_BUILD)/Vtb_pgh_scrub

test-scrub: $(SCRUB_BUILD)/Vtb_pgh_scrub $(SCRUB_CASES)
	$(SCRUB_BUILD)/Vtb_pgh_scrub +cases=$(SCRUB_CASES)

UNIT_TESTS += test-scrub
