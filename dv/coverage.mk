# Line, branch and cover point coverage of the test runs

COVERAGE ?= 1
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DATA := $(abspath $(COVERAGE_BUILD))/data
COVERAGE_MERGED := $(COVERAGE_BUILD)/merged.dat
COVERAGE_TARGET := 90
COVERAGE_SOURCES := $(sort $(shell cat rtl/pgh_top.f))
COVERAGE_PLAN := doc/verification.rst
VERILATOR_COVERAGE ?= verilator_coverage

# Instrument every Verilator testbench and give each simulation a coverage file of its own.
# The file is created before the run starts, so a run that ends without writing it leaves
# an empty file, which fails the report. A top-level run is named after its test (the
# shell variable of TOP_RUN), any other after its make target or testbench folder.
ifeq ($(COVERAGE),1)
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_ARGS = +verilator+coverage+file+$$(mkdir -p $(COVERAGE_DATA) && mktemp -p $(COVERAGE_DATA) \
  --suffix=.dat $${test:-$(notdir $(patsubst %/run.log,%,$@))}.XXXXXX)
endif

# Simulations of make test that must each leave a coverage file. test-tmr-netlist runs a
# gate netlist in Icarus and has no coverage.
COVERAGE_CHECKS = $(filter-out test-tmr-netlist,$(UNIT_TESTS))
COVERAGE_RUNS = $(COMMON_TESTS) $(BCH_TESTS) test-chan test-cpl test-ladder test-ldpc test-llr \
  test-match test-regs test-safe test-scrub test-top-models $(TOP_TESTS) throughput8 throughput1 \
  isolation scrub $(addprefix upset,$(UPSET_SEEDS))

.PHONY: coverage coverage-report

# Run the simulations of make test from a clean data folder, then merge and judge. A
# failing test fails the run after the report.
coverage:
	@rm -rf $(COVERAGE_DATA)
	@rm -f $(BCH_BUILD)/*/run.log $(COMMON_BUILD)/*/run.log
	@failed=0; \
	$(MAKE) --no-print-directory -k $(COVERAGE_CHECKS) || failed=1; \
	$(MAKE) --no-print-directory coverage-report || failed=1; \
	if [ $$failed -ne 0 ]; then echo "coverage: FAILED"; fi; \
	[ $$failed -eq 0 ]

# Merge and judge every coverage file in the data folder, which holds the runs since the
# folder was last removed
coverage-report:
	@mkdir -p $(COVERAGE_BUILD)
	@rm -f $(COVERAGE_MERGED)
	@files=$$(find $(COVERAGE_DATA) -name '*.dat' ! -empty 2> /dev/null | sort); \
	echo "== coverage: merging $$(wc -w <<< "$$files") coverage files"; \
	if [ -n "$$files" ]; then $(VERILATOR_COVERAGE) --write $(COVERAGE_MERGED) $$files; fi; \
	$(PYTHON) dv/coverage_report.py $(COVERAGE_MERGED) --target $(COVERAGE_TARGET) \
	  --exclusions dv/coverage_exclusions.tsv --sources $(COVERAGE_SOURCES) \
	  --plan $(COVERAGE_PLAN) --runs $(COVERAGE_DATA) --expect $(COVERAGE_RUNS) \
	  --uncovered $(COVERAGE_BUILD)/uncovered.txt
