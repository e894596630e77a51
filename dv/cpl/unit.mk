# Completion unit test

CPL_BUILD := $(BUILD)/cpl
CPL_SOURCES := $(shell cat rtl/pgh_cpl.f) dv/cpl/tb_pgh_cpl.sv
CPL_SEED ?=
SIM_OPT_tb_pgh_cpl := -O0

.PHONY: build-cpl test-cpl

$(CPL_BUILD)/obj/tb_pgh_cpl: $(CPL_SOURCES) rtl/pgh_cpl.f
	$(call VERILATE,$(CPL_BUILD)/obj,tb_pgh_cpl,--timescale 1ns/1ps -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
	  $(CPL_SOURCES))

build-cpl: $(CPL_BUILD)/obj/tb_pgh_cpl

# Run with the built-in seed, or another one with CPL_SEED=<n>
test-cpl: $(CPL_BUILD)/obj/tb_pgh_cpl
	$(CPL_BUILD)/obj/tb_pgh_cpl $(SIM_ARGS) $(if $(CPL_SEED),+seed=$(CPL_SEED))

UNIT_TESTS += test-cpl
