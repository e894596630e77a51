# Scrub unit test

SCRUB_BUILD := $(BUILD)/scrub
SCRUB_CASES := $(SCRUB_BUILD)/cases.txt
SCRUB_SOURCES := $(shell cat rtl/pgh_scrub.f) rtl/pgh_regs_apply.sv dv/scrub/tb_pgh_scrub.sv

# The same test with two partitions, the size of the unit's layout
SCRUB_SMALL_BUILD := $(SCRUB_BUILD)/partitions2
SCRUB_SMALL_CASES := $(SCRUB_SMALL_BUILD)/cases.txt

.PHONY: test-scrub test-scrub-small build-scrub

$(SCRUB_CASES): dv/scrub/make_cases.py $(wildcard model/pgh_model/*.py)
	@mkdir -p $(SCRUB_BUILD)
	$(PYTHON) dv/scrub/make_cases.py --out $@

$(SCRUB_SMALL_CASES): dv/scrub/make_cases.py $(wildcard model/pgh_model/*.py)
	@mkdir -p $(SCRUB_SMALL_BUILD)
	$(PYTHON) dv/scrub/make_cases.py --partitions 2 --out $@

# Unused package parameters and the assertion macros' use of rst_ni are common to every unit
$(SCRUB_BUILD)/obj/tb_pgh_scrub: $(SCRUB_SOURCES) rtl/pgh_scrub.f rtl/pgh_assert.svh
	$(call VERILATE,$(SCRUB_BUILD)/obj,tb_pgh_scrub,--timescale 1ns/1ps -Wno-UNUSEDPARAM \
	  -Wno-SYNCASYNCNET -Wno-UNUSEDSIGNAL $(SCRUB_SOURCES))

$(SCRUB_SMALL_BUILD)/obj/tb_pgh_scrub: $(SCRUB_SOURCES) rtl/pgh_scrub.f rtl/pgh_assert.svh
	$(call VERILATE,$(SCRUB_SMALL_BUILD)/obj,tb_pgh_scrub,--timescale 1ns/1ps -Wno-UNUSEDPARAM \
	  -Wno-SYNCASYNCNET -Wno-UNUSEDSIGNAL -GPartitions=2 $(SCRUB_SOURCES))

build-scrub: $(SCRUB_BUILD)/obj/tb_pgh_scrub $(SCRUB_CASES) $(SCRUB_SMALL_BUILD)/obj/tb_pgh_scrub \
  $(SCRUB_SMALL_CASES)

test-scrub: $(SCRUB_BUILD)/obj/tb_pgh_scrub $(SCRUB_CASES) test-scrub-small
	$(SCRUB_BUILD)/obj/tb_pgh_scrub $(SIM_ARGS) +cases=$(SCRUB_CASES)

test-scrub-small: $(SCRUB_SMALL_BUILD)/obj/tb_pgh_scrub $(SCRUB_SMALL_CASES)
	$(SCRUB_SMALL_BUILD)/obj/tb_pgh_scrub $(SIM_ARGS) +cases=$(SCRUB_SMALL_CASES)

UNIT_TESTS += test-scrub
