# LDPC engine unit test

LDPC_BUILD := $(BUILD)/ldpc
LDPC_TABLE := dv/tests/cases/pgh_code_table.hex
LDPC_CASES ?= $(LDPC_BUILD)/ldpc_cases.txt
LDPC_CASE_SET ?= --quick

.PHONY: test-ldpc test-ldpc-full

$(LDPC_BUILD)/ldpc_cases.txt: model/write_ldpc_vectors.py $(LDPC_TABLE)
	mkdir -p $(LDPC_BUILD)
	$(PYTHON) model/write_ldpc_vectors.py $(LDPC_CASE_SET) $@

$(LDPC_BUILD)/obj/tb_pgh_ldpc: rtl/pgh_ldpc.f $(shell sed 's/^/ /' rtl/pgh_ldpc.f 2>/dev/null) dv/ldpc/tb_pgh_ldpc.sv
	$(call VERILATE,$(LDPC_BUILD)/obj,tb_pgh_ldpc,syn/verilator_waivers.vlt dv/common/tb_waivers.vlt \
	  -f rtl/pgh_ldpc.f dv/ldpc/tb_pgh_ldpc.sv)

test-ldpc: $(LDPC_BUILD)/obj/tb_pgh_ldpc $(LDPC_BUILD)/ldpc_cases.txt
	$(LDPC_BUILD)/obj/tb_pgh_ldpc $(SIM_ARGS) +table=$(LDPC_TABLE) +cases=$(LDPC_BUILD)/ldpc_cases.txt

# Full case set, outside CI
test-ldpc-full: $(LDPC_BUILD)/obj/tb_pgh_ldpc
	mkdir -p $(LDPC_BUILD)
	$(PYTHON) model/write_ldpc_vectors.py $(LDPC_BUILD)/ldpc_cases_full.txt
	$(LDPC_BUILD)/obj/tb_pgh_ldpc $(SIM_ARGS) +table=$(LDPC_TABLE) +cases=$(LDPC_BUILD)/ldpc_cases_full.txt

UNIT_TESTS += test-ldpc

.PHONY: build-ldpc
build-ldpc: $(LDPC_BUILD)/obj/tb_pgh_ldpc
