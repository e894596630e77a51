# Top-level testbench

TOP_BUILD := $(BUILD)/top
TOP_VECTORS := $(TOP_BUILD)/vectors
TOP_FLAGS := $(VERILATOR_FLAGS) -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET -Idv/top
TOP_MODELS := dv/top/pgh_die_pkg.sv dv/top/pgh_vector_pkg.sv dv/top/pgh_apb_master.sv \
  dv/top/pgh_axi_memory.sv dv/top/pgh_nand_channel.sv
TOP_TESTS := smoke random1 random2 random3 quota dead erased reset quiesce stall ringfull
TOP_SCENARIOS := smoke random1 random2 random3 quota dead erased reset stall ringfull
TOP_RESULT = grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(1) | tail -n 1 | grep -q ' 0 failed$$'

.PHONY: build-top test-top test-top-models throughput isolation

# Model self-test, runs without the block
test-top-models:
	@mkdir -p $(TOP_BUILD)/models
	$(PYTHON) model/write_top_vectors.py bfm $(TOP_BUILD)/models/bfm.txt
	$(VERILATOR) $(TOP_FLAGS) dv/top/tb_waivers.vlt rtl/pgh_pkg.sv $(TOP_MODELS) \
	  dv/top/tb_pgh_bfm.sv --top-module tb_pgh_bfm --Mdir $(TOP_BUILD)/models/obj -o tb_pgh_bfm \
	  > $(TOP_BUILD)/models/build.log 2>&1 || { cat $(TOP_BUILD)/models/build.log; exit 1; }
	@set -o pipefail; $(TOP_BUILD)/models/obj/tb_pgh_bfm +vectors=$(TOP_BUILD)/models/bfm.txt \
	  2>&1 | tee $(TOP_BUILD)/models/sim.log
	@$(call TOP_RESULT,$(TOP_BUILD)/models/sim.log)

build-top: $(TOP_BUILD)/obj/tb_pgh_top

$(TOP_BUILD)/obj/tb_pgh_top: rtl/pgh_top.f $(shell cat rtl/pgh_top.f 2>/dev/null) rtl/pgh_assert.svh \
  $(TOP_MODELS) dv/top/tb_pgh_top.sv $(wildcard dv/top/tb_top_*.svh) dv/top/tb_waivers.vlt \
  syn/verilator_waivers.vlt
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(TOP_FLAGS) syn/verilator_waivers.vlt dv/top/tb_waivers.vlt -f rtl/pgh_top.f \
	  $(TOP_MODELS) dv/top/tb_pgh_top.sv --top-module tb_pgh_top --Mdir $(TOP_BUILD)/obj \
	  -o tb_pgh_top > $(TOP_BUILD)/build.log 2>&1 || { cat $(TOP_BUILD)/build.log; exit 1; }

# Write the vectors of every scenario
$(TOP_VECTORS)/%.txt: model/write_top_vectors.py model/pgh_model/*.py dv/tests/cases/pgh_code_table.hex
	@mkdir -p $(TOP_VECTORS)
	$(PYTHON) model/write_top_vectors.py $(if $(filter random%,$*),random --seed $(patsubst random%,%,$*) --count $(if $(filter random1,$*),64,32),$*) $@

# Run tests side by side, one process each, then add up their result lines; the vector
# folder defaults to $(TOP_VECTORS)
define TOP_RUN
	@mkdir -p $(TOP_BUILD)/runs
	@for test in $(1); do \
	  { $(TOP_BUILD)/obj/tb_pgh_top +dir=$(or $(2),$(TOP_VECTORS)) +tests=$$test 2>&1 \
	    | tee $(TOP_BUILD)/runs/$$test.log | sed "s/^/[$$test] /"; } & \
	done; wait
	@passed=0; failed=0; \
	for test in $(1); do \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TOP_BUILD)/runs/$$test.log | tail -n 1); \
	  if [ -z "$$line" ]; then echo "$$test: no result line"; failed=$$((failed + 1)); continue; fi; \
	  printf '%-12s %s\n' "$$test" "$$line"; \
	  passed=$$((passed + $${line%% passed*})); \
	  count=$${line##*, }; failed=$$((failed + $${count%% failed})); \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
endef

test-top: test-top-models build-top $(addprefix $(TOP_VECTORS)/,$(addsuffix .txt,$(TOP_SCENARIOS)))
	$(call TOP_RUN,$(TOP_TESTS))

throughput: build-top $(TOP_VECTORS)/throughput8.txt $(TOP_VECTORS)/throughput1.txt
	$(call TOP_RUN,throughput8 throughput1)

# Engine share of every partition while partition 0 sits in soft decode
isolation: build-top $(TOP_VECTORS)/isolation.txt
	$(call TOP_RUN,isolation)

UNIT_TESTS += test-top
UNIT_TESTS += throughput

# The same run with buffer quotas and reserves sized by weight
TOP_WEIGHTED := $(TOP_BUILD)/vectors_weighted

$(TOP_WEIGHTED)/isolation.txt: model/write_top_vectors.py model/pgh_model/*.py dv/tests/cases/pgh_code_table.hex
	@mkdir -p $(TOP_WEIGHTED)
	$(PYTHON) model/write_top_vectors.py isolation --weighted-quotas $@

.PHONY: isolation-weighted
isolation-weighted: build-top $(TOP_WEIGHTED)/isolation.txt
	$(call TOP_RUN,isolation,$(TOP_WEIGHTED))

# Patrol at the largest budget beside full playback, with SRAM scrubbing on
SCRUB_PER_CHANNEL ?= 32

$(TOP_VECTORS)/scrub.txt: model/write_top_vectors.py model/pgh_model/*.py dv/tests/cases/pgh_code_table.hex
	@mkdir -p $(TOP_VECTORS)
	$(PYTHON) model/write_top_vectors.py scrub --per-channel $(SCRUB_PER_CHANNEL) $@

.PHONY: scrub-playback
scrub-playback: build-top $(TOP_VECTORS)/scrub.txt
	$(call TOP_RUN,scrub)

UNIT_TESTS += scrub-playback
