# Recovery ladder unit test

LADDER_BUILD := $(BUILD)/ladder
LADDER_CASES := $(LADDER_BUILD)/ladder_cases.txt
LADDER_SOURCES := $(shell cat rtl/pgh_ladder.f) dv/formal/pgh_ladder_admit_props.sv \
  dv/ladder/tb_ladder.sv

.PHONY: test-ladder

$(LADDER_CASES): dv/ladder/make_cases.py $(wildcard model/pgh_model/*.py)
	$(PYTHON) dv/ladder/make_cases.py --out $@

# Unused package parameters and the assertion macros' use of rst_ni are common to every unit. The
# testbench writes register copies as upsets would. The admission ring properties of the formal
# set are bound into the admission unit.
$(LADDER_BUILD)/obj/tb_ladder: $(LADDER_SOURCES) dv/ladder/tb_ladder_scrub.svh \
  dv/ladder/tb_ladder_upset.svh rtl/pgh_ladder.f
	$(call VERILATE,$(LADDER_BUILD)/obj,tb_ladder,-Idv/ladder --timescale 1ns/1ps \
	  -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET -Wno-MULTIDRIVEN $(LADDER_SOURCES))

# The arbiter testbench writes the pointer copies as upsets would
$(LADDER_BUILD)/arbiter/tb_ladder_arbiter: rtl/pgh_pkg.sv rtl/pgh_tmr_copy.sv rtl/pgh_tmr_reg.sv \
  rtl/pgh_ladder_arbiter.sv dv/ladder/tb_ladder_arbiter.sv
	$(call VERILATE,$(LADDER_BUILD)/arbiter,tb_ladder_arbiter,--timescale 1ns/1ps \
	  -Wno-UNUSEDPARAM -Wno-MULTIDRIVEN $^)

# The event stage testbench leaves the outputs it does not check open and writes register
# copies as upsets would
$(LADDER_BUILD)/events/tb_ladder_events: $(shell cat rtl/pgh_ladder.f) rtl/pgh_ladder.f \
  dv/ladder/tb_ladder_events.sv
	$(call VERILATE,$(LADDER_BUILD)/events,tb_ladder_events,--timescale 1ns/1ps \
	  -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET -Wno-PINCONNECTEMPTY -Wno-MULTIDRIVEN \
	  $(shell cat rtl/pgh_ladder.f) \
	  dv/ladder/tb_ladder_events.sv)

LADDER_DIRECTED := $(LADDER_BUILD)/arbiter/tb_ladder_arbiter $(LADDER_BUILD)/events/tb_ladder_events

test-ladder: $(LADDER_BUILD)/obj/tb_ladder $(LADDER_DIRECTED) $(LADDER_CASES)
	$(LADDER_BUILD)/arbiter/tb_ladder_arbiter $(SIM_ARGS)
	$(LADDER_BUILD)/events/tb_ladder_events $(SIM_ARGS)
	$(LADDER_BUILD)/obj/tb_ladder $(SIM_ARGS) +cases=$(LADDER_CASES)

UNIT_TESTS += test-ladder

.PHONY: build-ladder
build-ladder: $(LADDER_BUILD)/obj/tb_ladder $(LADDER_DIRECTED)
