# Unit tests on the SRAM macro models

MACRO_BUILD := $(BUILD)/macros
MACRO_UNITS := ldpc bch chan cpl llr ladder
MACRO_FLAGS = $(VERILATOR_FLAGS) +define+PGH_SRAM_MACROS dv/sram/pgh_sram_models.sv

.PHONY: test-macros $(addprefix test-macros-,$(MACRO_UNITS))

test-macros: $(addprefix test-macros-,$(MACRO_UNITS))

# Build and run one unit test in its own folder. The object rules do not see the models,
# so remove $(MACRO_BUILD) after you change them.
$(addprefix test-macros-,$(MACRO_UNITS)): test-macros-%:
	@echo "== test-$*: on the SRAM macro models"
	+@$(MAKE) --no-print-directory test-$* BUILD=$(MACRO_BUILD) VERILATOR_FLAGS="$(MACRO_FLAGS)"
