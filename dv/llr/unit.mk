# Buffer unit test

LLR_BUILD := $(BUILD)/llr
LLR_VECTORS := $(LLR_BUILD)/quota_vectors.txt

.PHONY: build-llr test-llr

$(LLR_BUILD)/obj/tb_pgh_llr: $(shell cat rtl/pgh_llr.f) rtl/pgh_llr.f dv/llr/tb_pgh_llr.sv
	$(call VERILATE,$(LLR_BUILD)/obj,tb_pgh_llr,syn/verilator_waivers.vlt --timescale 1ns/1ps \
	  -f rtl/pgh_llr.f dv/llr/tb_pgh_llr.sv)

$(LLR_VECTORS): model/write_quota_vectors.py model/pgh_model/quota.py
	$(PYTHON) model/write_quota_vectors.py --out $@

build-llr: $(LLR_BUILD)/obj/tb_pgh_llr

test-llr: build-llr $(LLR_VECTORS)
	$(LLR_BUILD)/obj/tb_pgh_llr $(SIM_ARGS) +quota_vectors=$(LLR_VECTORS)

UNIT_TESTS += test-llr
