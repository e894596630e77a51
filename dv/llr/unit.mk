# Buffer unit test

LLR_BUILD := $(BUILD)/llr

.PHONY: build-llr test-llr

$(LLR_BUILD)/obj/Vtb_pgh_llr: $(shell cat rtl/pgh_llr.f) rtl/pgh_llr.f dv/llr/tb_pgh_llr.sv
	@mkdir -p $(LLR_BUILD)
	$(VERILATOR) $(VERILATOR_FLAGS) syn/verilator_waivers.vlt --timescale 1ns/1ps \
	  --top-module tb_pgh_llr -f rtl/pgh_llr.f dv/llr/tb_pgh_llr.sv -Mdir $(LLR_BUILD)/obj

build-llr: $(LLR_BUILD)/obj/Vtb_pgh_llr

test-llr: build-llr
	$(LLR_BUILD)/obj/Vtb_pgh_llr

UNIT_TESTS += test-llr
