# Buffer unit test

LLR_BUILD := $(BUILD)/llr

.PHONY: build-llr test-llr

$(LLR_BUILD)/obj/tb_pgh_llr: $(shell cat rtl/pgh_llr.f) rtl/pgh_llr.f dv/llr/tb_pgh_llr.sv
	$(call VERILATE,$(LLR_BUILD)/obj,tb_pgh_llr,syn/verilator_waivers.vlt --timescale 1ns/1ps \
	  -f rtl/pgh_llr.f dv/llr/tb_pgh_llr.sv)

build-llr: $(LLR_BUILD)/obj/tb_pgh_llr

test-llr: build-llr
	$(LLR_BUILD)/obj/tb_pgh_llr $(SIM_ARGS)

UNIT_TESTS += test-llr
