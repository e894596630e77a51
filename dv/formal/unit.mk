# Formal proofs

FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 300

.PHONY: formal

formal:
	bash dv/formal/run.sh $(FORMAL_BUILD) $(FORMAL_JOBS) $(FORMAL_TIMEOUT)
