# Completion unit test

CPL_BUILD := $(BUILD)/cpl
CPL_SOURCES := $(shell cat rtl/pgh_cpl.f) dv/cpl/tb_pgh_cpl.sv
CPL_FLAGS := --timescale 1ns/1ps -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET
CPL_SEED ?=
SIM_OPT_tb_pgh_cpl := -O0

# Partitions of the reduced build, which is the size the unit is laid out at
CPL_REDUCED_PARTITIONS := 2

.PHONY: build-cpl test-cpl

$(CPL_BUILD)/obj/tb_pgh_cpl: $(CPL_SOURCES) rtl/pgh_cpl.f
	$(call VERILATE,$(CPL_BUILD)/obj,tb_pgh_cpl,$(CPL_FLAGS) $(CPL_SOURCES))

$(CPL_BUILD)/reduced/tb_pgh_cpl: $(CPL_SOURCES) rtl/pgh_cpl.f
	$(call VERILATE,$(CPL_BUILD)/reduced,tb_pgh_cpl,$(CPL_FLAGS) \
	  -GPartitions=$(CPL_REDUCED_PARTITIONS) $(CPL_SOURCES))

build-cpl: $(CPL_BUILD)/obj/tb_pgh_cpl $(CPL_BUILD)/reduced/tb_pgh_cpl

# Run with the built-in seed, or another one with CPL_SEED=<n>, at full and at reduced size
test-cpl: $(CPL_BUILD)/obj/tb_pgh_cpl $(CPL_BUILD)/reduced/tb_pgh_cpl
	@echo "== tb_pgh_cpl: full size"
	$(CPL_BUILD)/obj/tb_pgh_cpl $(SIM_ARGS) $(if $(CPL_SEED),+seed=$(CPL_SEED))
	@echo "== tb_pgh_cpl: $(CPL_REDUCED_PARTITIONS) partitions"
	$(CPL_BUILD)/reduced/tb_pgh_cpl $(SIM_ARGS) $(if $(CPL_SEED),+seed=$(CPL_SEED))

UNIT_TESTS += test-cpl
