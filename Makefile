# Pronghorn-LDPC build and test entry points

SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
VERILATOR_FLAGS ?= --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique -O2 -j 4 -Irtl
UNIT_TESTS :=

.PHONY: all lint test elab model-test clean

all: lint test elab

# Pull in lint, elaboration and each unit's test rules
include syn/lint.mk
include syn/elab.mk
include syn/synth.mk
include $(sort $(wildcard dv/*/unit.mk))

model-test:
	$(PYTHON) -m pytest -q model/tests

test: model-test $(UNIT_TESTS)

clean:
	rm -rf $(BUILD)

.PHONY: mutants
mutants:
	bash dv/mutants/run.sh
