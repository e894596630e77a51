# Line and branch coverage of the RTL

COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DATA := $(abspath $(COVERAGE_BUILD))/data
COVERAGE_TARGET := 90
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_UNITS := test-common test-ldpc test-bch test-match test-chan test-llr test-ladder \
  test-regs test-scrub test-safe test-cpl
COVERAGE_TOP_TESTS := smoke random1 quota dead erased reset quiesce stall ringfull nine erasedretry \
  resetsoft stallsoft mix1 mix2 mix3
COVERAGE_SOURCES := $(sort $(shell cat rtl/pgh_top.f))
VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage coverage-top

# Run every unit testbench, then the top-level tests, in a build with coverage, one data
# file per simulation, then merge and judge them. A failing test fails the run after the
# report. The units go first so that their runs do not wait behind the top-level compile.
coverage:
	@rm -rf $(COVERAGE_DATA) $(COVERAGE_BUILD)/top/coverage_runs
	@find $(COVERAGE_BUILD) -name run.log -delete 2> /dev/null || true
	@mkdir -p $(COVERAGE_DATA)
	@echo "== coverage: units $(COVERAGE_UNITS)"
	@echo "== coverage: top-level tests $(COVERAGE_TOP_TESTS)"
	@failed=0; \
	for stage in '$(COVERAGE_UNITS)' coverage-top; do \
	  $(MAKE) --no-print-directory -k BUILD=$(COVERAGE_BUILD) \
	    'VERILATOR_FLAGS=$(VERILATOR_FLAGS) $(COVERAGE_FLAGS)' \
	    'SIM_ARGS=$(SIM_ARGS) +verilator+coverage+file+$$$$(mktemp -p $(COVERAGE_DATA) --suffix=.dat run.XXXXXX)' \
	    $$stage || failed=1; \
	done; \
	echo "== coverage: merging $$(ls $(COVERAGE_DATA) | wc -l) data files"; \
	find $(COVERAGE_DATA) -name 'run.*.dat' -empty -printf 'empty coverage file %f\n' \
	  -exec false {} + || failed=1; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_DATA)/run.*.dat || failed=1; \
	$(PYTHON) dv/coverage_report.py $(COVERAGE_BUILD)/merged.dat --target $(COVERAGE_TARGET) \
	  --exclusions dv/coverage_exclusions.tsv --sources $(COVERAGE_SOURCES) \
	  --uncovered $(COVERAGE_BUILD)/uncovered.txt || failed=1; \
	if [ $$failed -ne 0 ]; then echo "coverage: FAILED"; fi; \
	[ $$failed -eq 0 ]

# Run the top-level tests within make's job slots, for the coverage build only
COVERAGE_TOP_RUNS := $(TOP_BUILD)/coverage_runs

coverage-top: $(addprefix $(COVERAGE_TOP_RUNS)/,$(addsuffix .log,$(COVERAGE_TOP_TESTS)))

$(COVERAGE_TOP_RUNS)/%.log: $(TOP_BUILD)/obj/tb_pgh_top \
  $(addprefix $(TOP_VECTORS)/,$(addsuffix .txt,$(TOP_SCENARIOS)))
	@mkdir -p $(COVERAGE_TOP_RUNS)
	@echo "== $*: running"
	@$(TOP_BUILD)/obj/tb_pgh_top $(SIM_ARGS) +dir=$(TOP_VECTORS) +tests=$* > $@.tmp 2>&1; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $@.tmp | tail -n 1); \
	  echo "$*: $${line:-no result line}"; \
	  [[ "$$line" == *" 0 failed" ]] || { tail -n 20 $@.tmp; exit 1; }
	@mv $@.tmp $@
