# Buffer unit test

LLR_BUILD := $(BUILD)/llr
LLR_VECTORS := $(LLR_BUILD)/quota_vectors.txt
LLR_SMALL_BUILD := $(LLR_BUILD)/small
LLR_SMALL_VECTORS := $(LLR_SMALL_BUILD)/quota_vectors.txt

.PHONY: build-llr test-llr

$(LLR_BUILD)/obj/tb_pgh_llr: $(shell cat rtl/pgh_llr.f) rtl/pgh_llr.f dv/llr/tb_pgh_llr.sv
	$(call VERILATE,$(LLR_BUILD)/obj,tb_pgh_llr,syn/verilator_waivers.vlt --timescale 1ns/1ps \
	  -f rtl/pgh_llr.f dv/llr/tb_pgh_llr.sv)

$(LLR_VECTORS): model/write_quota_vectors.py model/pgh_model/quota.py
	$(PYTHON) model/write_quota_vectors.py --out $@

# Build the unit again at the layout size of 4 buffers and 8 lanes
$(LLR_SMALL_BUILD)/obj/tb_pgh_llr: $(shell cat rtl/pgh_llr.f) rtl/pgh_llr.f dv/llr/tb_pgh_llr.sv
	$(call VERILATE,$(LLR_SMALL_BUILD)/obj,tb_pgh_llr,syn/verilator_waivers.vlt --timescale 1ns/1ps \
	  -GBuffers=4 -GLanes=8 -f rtl/pgh_llr.f dv/llr/tb_pgh_llr.sv)

$(LLR_SMALL_VECTORS): model/write_quota_vectors.py model/pgh_model/quota.py
	$(PYTHON) model/write_quota_vectors.py --buffers 4 --out $@

build-llr: $(LLR_BUILD)/obj/tb_pgh_llr $(LLR_SMALL_BUILD)/obj/tb_pgh_llr

test-llr: build-llr $(LLR_VECTORS) $(LLR_SMALL_VECTORS)
	$(LLR_BUILD)/obj/tb_pgh_llr $(SIM_ARGS) +quota_vectors=$(LLR_VECTORS)
	$(LLR_SMALL_BUILD)/obj/tb_pgh_llr $(SIM_ARGS) +quota_vectors=$(LLR_SMALL_VECTORS)

UNIT_TESTS += test-llr
