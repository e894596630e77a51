# Pronghorn-LDPC build and test entry points

SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
VERILATOR_FLAGS ?= --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique -O2 -Irtl
UNIT_TESTS :=

.PHONY: all lint test elab model-test clean

all: lint test elab

# Compiler optimization of the testbench builds
# -O1 compiles faster than Verilator's default -Os and runs as fast or faster. A testbench
# that runs for a second or two sets SIM_OPT_<top module> := -O0 in its unit.mk, because
# its compile takes far longer than its run.
SIM_OPT ?= -O1
sim_opt = $(or $(SIM_OPT_$(1)),$(SIM_OPT))

# Use ccache when it is installed
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
endif

# Jobs of one testbench compile when make runs without -j
COMPILE_JOBS ?= $(shell nproc)

# Verilate a testbench and compile it within make's own job slots
#   $(call VERILATE,<object folder>,<top module>,<sources and options>)
# leaves the executable <object folder>/<top module> and the logs verilate.log and compile.log
# beside it. Every unit.mk builds its testbenches this way, so that make -j sizes the whole run,
# and passes $(SIM_ARGS) to every run. A unit with mutants also names a build-<unit> target
# and keeps its vectors under $(BUILD)/<unit>, where the mutants start from. The builds and
# runs carry the coverage options of dv/coverage.mk unless COVERAGE=0.
define VERILATE
	@mkdir -p $(1)
	@echo "== $(2): verilating"
	@$(VERILATOR) $(VERILATOR_FLAGS) $(COVERAGE_FLAGS) --cc --exe --main --timing \
	  --top-module $(2) --Mdir $(1) -o $(2) $(3) > $(1)/verilate.log 2>&1 \
	  || { cat $(1)/verilate.log; echo "$(2): verilation FAILED"; exit 1; }
	@echo "== $(2): compiling at $(call sim_opt,$(2))"
	+@mkdir -p $(1) && $(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j$(COMPILE_JOBS)) \
	  -C $(1) -f V$(2).mk \
	  $(if $(SIM_OPT_INITIAL_$(2)),-f $(CURDIR)/dv/initial_opt.mk TOP_CLASS=V$(2) \
	  INITIAL_OPT=$(SIM_OPT_INITIAL_$(2))) OPT_FAST=$(call sim_opt,$(2)) \
	  > $(1)/compile.log 2>&1 \
	  || { tail -n 40 $(1)/compile.log; echo "$(2): compile FAILED"; exit 1; }
endef

# Arguments of every testbench run
# The seed fixes $urandom and the random initial state that --x-initial unique leaves to run
# time, so every figure repeats exactly. Override SIM_SEED to draw another initial state.
SIM_SEED ?= 1
SIM_INIT ?= 2
SIM_ARGS = +verilator+seed+$(SIM_SEED) +verilator+rand+reset+$(SIM_INIT) $(COVERAGE_ARGS)

# Pull in lint, elaboration and each unit's test rules
include syn/lint.mk
include syn/elab.mk
include syn/synth.mk
include syn/pnr.mk
include $(sort $(wildcard dv/*/unit.mk))
include syn/gate.mk
include dv/coverage.mk

model-test:
	$(PYTHON) -m pytest -q model/tests

test: model-test $(UNIT_TESTS)

# Name every check that CI runs, one a line. CI runs coverage-report after all of them.
# The longest chains come first, because make -j starts jobs in the order of its goals.
# TOP_CHECKS are the runs of the two top-level builds, which CI gives a make of its own,
# so that they start as soon as their build is done. Add every new top-level run there.
TOP_CHECKS := test-top test-upset test-upset-doubles isolation throughput scrub-playback
CHECKS_FIRST := $(TOP_CHECKS) test-cpl formal lint-pgh_top
ALL_CHECKS = $(LINT_CHECKS) model-test $(UNIT_TESTS) $(ELAB_CHECKS) formal
.PHONY: checks top-checks
checks:
	@printf '%s\n' $(foreach check,$(CHECKS_FIRST),$(filter $(check),$(ALL_CHECKS))) \
	  $(filter-out $(CHECKS_FIRST),$(ALL_CHECKS))

top-checks:
	@printf '%s\n' $(filter $(TOP_CHECKS),$(ALL_CHECKS))

# Pass marks of the checks
# CI asks make for these files rather than for the checks, so that one make -k run tells
# which checks passed, and only a check without its mark is run again alone.
CHECK_MARKS := $(BUILD)/ci/pass
$(addprefix $(CHECK_MARKS)/,$(ALL_CHECKS)): $(CHECK_MARKS)/%: %
	@mkdir -p $(@D) && touch $@

clean:
	rm -rf $(BUILD)

.PHONY: mutants
mutants:
	bash dv/mutants/run.sh

# One goal per mutant, which waits for its unit's test, so that CI starts the mutants of a
# unit as soon as that test passes and runs them beside the other checks. The slow units
# come first. A goal passes whatever the outcome, because dv/mutants/run.sh counts the
# outcomes after the make.
MUTANT_ORDER := cpl match ldpc ladder
MUTANT_ROWS := $(shell awk -F'\t' -v order=" $(MUTANT_ORDER) " \
  '/^M/ { key = index(order, " " $$3 " "); print (key ? key : 999), $$1 "@" $$8 }' \
  dv/mutants/mutants.tsv | sort -n -s -k1,1 | cut -d' ' -f2)
MUTANT_CHECKS := $(foreach row,$(MUTANT_ROWS),mutant-$(firstword $(subst @, ,$(row))))
$(foreach row,$(MUTANT_ROWS),$(eval mutant-$(firstword $(subst @, ,$(row))): $(lastword $(subst @, ,$(row)))))

.PHONY: mutant-checks $(MUTANT_CHECKS)
mutant-checks:
	@printf '%s\n' $(MUTANT_CHECKS)

$(MUTANT_CHECKS): mutant-%:
	@bash dv/mutants/run.sh one $*
