# Top-level testbench

TOP_BUILD := $(BUILD)/top
TOP_VECTORS := $(TOP_BUILD)/vectors
UPSET_TARGETS := $(TOP_BUILD)/upset_targets.txt
TOP_FLAGS := -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET -Idv/top
TOP_MODELS := dv/top/pgh_die_pkg.sv dv/top/pgh_vector_pkg.sv dv/top/pgh_apb_master.sv \
  dv/top/pgh_axi_memory.sv dv/top/pgh_nand_channel.sv
TOP_UPSET := dv/top/tb_upset_public.vlt dv/top/tb_upset_dpi.cpp
TOP_CHECKERS := dv/top/pgh_invariant_checker.sv dv/top/pgh_top_cover.sv
TOP_WRITERS := dv/top/pgh_upset_copy_writer.sv dv/top/pgh_upset_word_writer_1p.sv \
  dv/top/pgh_upset_word_writer_1r1w.sv
TOP_TESTS := smoke random1 random2 random3 quota dead erased reset quiesce stall ringfull
TOP_TESTS += tablereload tablequiesce
TOP_SCENARIOS := smoke random1 random2 random3 quota dead erased reset stall ringfull

# Ladder, reset, quiesce and mixed-traffic corner cases
TOP_CORNER_TESTS := nine erasedretry resetsoft stallsoft mix1 mix2 mix3 memerr quiescegap
TOP_TESTS += $(TOP_CORNER_TESTS)
TOP_SCENARIOS += nine erasedretry softreset mix1 mix2 mix3

# Partition error states and quiesce at a full completion ring, on the random2 and ringfull
# vectors. A failed check of an issue named in TOP_KNOWN_ISSUES prints a KNOWN ISSUE line
# instead of failing. Remove a name once its fix is in.
TOP_ERROR_TESTS := recorderror fetcherror quiescefull
TOP_TESTS += $(TOP_ERROR_TESTS)

# A full buffer pool with reads waiting on every channel, soft reads at the quota, reset,
# quiesce and a cleared enable while a transfer waits for a buffer, and enables beside a
# disabled partition with contexts in flight, and a region shrunk below the ring position
TOP_POOL_TESTS := fullpool softquota waitreset waitquiesce waitdisable enableoverlap
TOP_POOL_TESTS += regionshrink
TOP_TESTS += $(TOP_POOL_TESTS)
TOP_SCENARIOS += fullpool softquota

# Engine mask, weight, quota, reserve, region and ring settings changed under traffic, and
# applies pending across a disable and a quiesce, on the fullpool vectors
TOP_MODE_TESTS := modemask modereserve moderings modepause
TOP_TESTS += $(TOP_MODE_TESTS)

# Channel faults on seven channels beside one clean channel
TOP_TESTS += chanfault
TOP_SCENARIOS += chanfault

# A disabled timeout, a timeout rewritten under a running count, reads that wait for a buffer
# for longer than the timeout on the fullpool vectors, the fault counter at its limit with
# the interrupt, and a merge-plane error under a framing fault. The merge case takes its
# array from the upset target list.
TOP_CHANNEL_TESTS := chanzero chanrewrite chanwait chansaturate chanmemerr
TOP_CHANNEL_SCENARIOS := chanzero chanrewrite chansaturate chanmemerr
TOP_TESTS += $(TOP_CHANNEL_TESTS)
TOP_SCENARIOS += $(TOP_CHANNEL_SCENARIOS)

# Eight and nine BCH errors at the ends of the BCH word, decodes that stop at the iteration
# limit or in its extension, every ladder step up to the raw step, the erased threshold, and
# more refresh requests than the queue holds
TOP_LIMIT_TESTS := bchlimit ldpclimit ladderlimit refreshfull
TOP_TESTS += $(TOP_LIMIT_TESTS)
TOP_SCENARIOS += $(TOP_LIMIT_TESTS)

# Unmapped addresses, partial strobes, PPROT and back-to-back transfers in every register window,
# a reset in mid-traffic with a read started in reset and every stated reset value, and the scrub
# pace, enable, pass limit and late flags
TOP_AUDIT_TESTS := auditapb auditreset auditscrub
TOP_TESTS += $(TOP_AUDIT_TESTS)
TOP_KNOWN_ISSUES :=

TOP_RESULT = grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(1) | tail -n 1 | grep -q ' 0 failed$$'

.PHONY: build-top test-top test-top-models test-top-errors test-top-pool test-top-limits throughput
.PHONY: test-top-channel

SIM_OPT_tb_pgh_bfm := -O0
SIM_OPT_INITIAL_tb_pgh_top := -O0

# Model self-test, runs without the block
$(TOP_BUILD)/models/bfm.txt: model/write_top_vectors.py model/pgh_model/*.py
	@mkdir -p $(TOP_BUILD)/models
	$(PYTHON) model/write_top_vectors.py bfm $@

$(TOP_BUILD)/models/obj/tb_pgh_bfm: rtl/pgh_pkg.sv $(TOP_MODELS) dv/top/tb_pgh_bfm.sv dv/top/tb_waivers.vlt
	$(call VERILATE,$(TOP_BUILD)/models/obj,tb_pgh_bfm,$(TOP_FLAGS) dv/top/tb_waivers.vlt rtl/pgh_pkg.sv \
	  $(TOP_MODELS) dv/top/tb_pgh_bfm.sv)

test-top-models: $(TOP_BUILD)/models/obj/tb_pgh_bfm $(TOP_BUILD)/models/bfm.txt
	@set -o pipefail; $(TOP_BUILD)/models/obj/tb_pgh_bfm $(SIM_ARGS) +vectors=$(TOP_BUILD)/models/bfm.txt \
	  2>&1 | tee $(TOP_BUILD)/models/sim.log
	@$(call TOP_RESULT,$(TOP_BUILD)/models/sim.log)

# Invariant checker alone, with legal sequences and one planted fault per case. The build
# leaves out -Irtl, so that the checker's bind into pgh_top finds no module and the block is
# not parsed.
CHECKER_BUILD := $(TOP_BUILD)/checker
SIM_OPT_tb_pgh_invariant_checker := -O0

.PHONY: test-invariant-checker

$(CHECKER_BUILD)/obj/tb_pgh_invariant_checker: VERILATOR_FLAGS := $(filter-out -Irtl,$(VERILATOR_FLAGS))
$(CHECKER_BUILD)/obj/tb_pgh_invariant_checker: rtl/pgh_pkg.sv dv/top/pgh_invariant_checker.sv \
  dv/top/tb_pgh_invariant_checker.sv
	$(call VERILATE,$(CHECKER_BUILD)/obj,tb_pgh_invariant_checker,-Wno-UNUSEDPARAM $^)

test-invariant-checker: $(CHECKER_BUILD)/obj/tb_pgh_invariant_checker
	@set -o pipefail; $< $(SIM_ARGS) 2>&1 | tee $(CHECKER_BUILD)/sim.log
	@$(call TOP_RESULT,$(CHECKER_BUILD)/sim.log)

UNIT_TESTS += test-invariant-checker

# Top testbench build
# The upset writers (TOP_WRITERS) are bound into every TMR copy and RAM
# array, and the upset DPI helper reads those signals through VPI and writes them through
# the writers, so every test, upset seeds included, runs on the one build.
TOP_SOURCES := rtl/pgh_top.f $(shell cat rtl/pgh_top.f 2>/dev/null) rtl/pgh_assert.svh $(TOP_MODELS) \
  dv/top/tb_upset_dpi.cpp $(TOP_WRITERS) $(TOP_CHECKERS) dv/top/tb_pgh_top.sv \
  $(wildcard dv/top/*.svh) dv/top/tb_waivers.vlt dv/top/tb_upset_public.vlt syn/verilator_waivers.vlt
TOP_VERILATOR_ARGS := $(TOP_FLAGS) --vpi syn/verilator_waivers.vlt dv/top/tb_waivers.vlt \
  dv/top/tb_upset_public.vlt -f rtl/pgh_top.f $(TOP_MODELS) dv/top/tb_upset_dpi.cpp \
  $(TOP_WRITERS) $(TOP_CHECKERS) dv/top/tb_pgh_top.sv

build-top: $(TOP_BUILD)/obj/tb_pgh_top

# Run one top-level Verilator at a time. Each takes about 1.4 GB with coverage, and about 19 GB
# if the long checking tasks are inlined again.
TOP_VERILATE_LOCK ?= $(TOP_BUILD)/verilate.lock
$(TOP_BUILD)/obj/tb_pgh_top: VERILATOR := flock $(TOP_VERILATE_LOCK) $(VERILATOR)

$(TOP_BUILD)/obj/tb_pgh_top: $(TOP_SOURCES)
	$(call VERILATE,$(TOP_BUILD)/obj,tb_pgh_top,$(TOP_VERILATOR_ARGS))

# Write the vectors of every scenario
$(TOP_VECTORS)/%.txt: model/write_top_vectors.py model/pgh_model/*.py dv/tests/cases/pgh_code_table.hex \
  dv/tests/cases/bch_nine.txt dv/tests/cases/late_page.txt
	@mkdir -p $(TOP_VECTORS)
	$(PYTHON) model/write_top_vectors.py $(if $(filter random%,$*),random --seed $(patsubst random%,%,$*) --count $(if $(filter random1,$*),64,32),$(if $(filter mix%,$*),mix --seed $(patsubst mix%,%,$*) --count 32,$*)) $@

# Run tests side by side, one process each, then add up their result lines; the vector
# folder defaults to $(TOP_VECTORS), further plusargs may name $$test, the log folder
# defaults to $(TOP_BUILD)/runs, and a fifth argument may prefix each run's command. Each
# test's CPU time is printed beside its result.

define TOP_RUN
	@mkdir -p $(or $(4),$(TOP_BUILD)/runs)
	@for test in $(1); do \
	  ( TIMEFORMAT=%0U; { time { $(5) $(TOP_BUILD)/obj/tb_pgh_top $(SIM_ARGS) +dir=$(or $(2),$(TOP_VECTORS)) \
	    +tests=$$test $(3) 2>&1 | tee $(or $(4),$(TOP_BUILD)/runs)/$$test.log | sed "s/^/[$$test] /"; }; } \
	    2> $(or $(4),$(TOP_BUILD)/runs)/$$test.cpu ) & \
	done; wait
	@passed=0; failed=0; \
	for test in $(1); do \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(or $(4),$(TOP_BUILD)/runs)/$$test.log | tail -n 1); \
	  if [ -z "$$line" ]; then echo "$$test: no result line"; failed=$$((failed + 1)); continue; fi; \
	  printf '%-12s %s (%s CPU-s)\n' "$$test" "$$line" "$$(tail -n 1 $(or $(4),$(TOP_BUILD)/runs)/$$test.cpu)"; \
	  passed=$$((passed + $${line%% passed*})); \
	  count=$${line##*, }; count=$${count%% failed}; \
	  failed=$$((failed + count)); \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
endef

# Run the short tests at a lower priority. CI starts every top-level run at once, and the
# long runs beside them (isolation, the upset campaigns, scrub playback) then keep a core
# each, so that the last of them does not end long after the short ones.
TOP_SHORT_PRIORITY := nice -n 10

test-top: test-top-models build-top $(addprefix $(TOP_VECTORS)/,$(addsuffix .txt,$(TOP_SCENARIOS))) \
  $(UPSET_TARGETS)
	$(call TOP_RUN,$(TOP_TESTS),,+known_issues=$(TOP_KNOWN_ISSUES) +targets=$(UPSET_TARGETS),,$(TOP_SHORT_PRIORITY))

# The error and full-ring tests alone, outside make test
test-top-errors: build-top $(TOP_VECTORS)/random2.txt $(TOP_VECTORS)/ringfull.txt
	$(call TOP_RUN,$(TOP_ERROR_TESTS),,+known_issues=$(TOP_KNOWN_ISSUES))

# The buffer pool tests alone, outside make test
test-top-pool: build-top $(TOP_VECTORS)/fullpool.txt $(TOP_VECTORS)/softquota.txt
	$(call TOP_RUN,$(TOP_POOL_TESTS),,+known_issues=$(TOP_KNOWN_ISSUES))

# The settings tests alone, outside make test
.PHONY: test-top-modes
test-top-modes: build-top $(TOP_VECTORS)/fullpool.txt
	$(call TOP_RUN,$(TOP_MODE_TESTS),,+known_issues=$(TOP_KNOWN_ISSUES))

# The limit tests alone, outside make test
.PHONY: test-top-limits
test-top-limits: build-top $(addprefix $(TOP_VECTORS)/,$(addsuffix .txt,$(TOP_LIMIT_TESTS)))
	$(call TOP_RUN,$(TOP_LIMIT_TESTS),,+known_issues=$(TOP_KNOWN_ISSUES))

# The audit cases alone, outside make test
.PHONY: test-top-audit
test-top-audit: build-top $(TOP_VECTORS)/refreshfull.txt $(TOP_VECTORS)/random2.txt $(TOP_VECTORS)/smoke.txt
	$(call TOP_RUN,$(TOP_AUDIT_TESTS),,+known_issues=$(TOP_KNOWN_ISSUES))

# The channel limit tests alone, outside make test
test-top-channel: build-top \
  $(addprefix $(TOP_VECTORS)/,$(addsuffix .txt,$(TOP_CHANNEL_SCENARIOS) fullpool)) $(UPSET_TARGETS)
	$(call TOP_RUN,$(TOP_CHANNEL_TESTS),,+known_issues=$(TOP_KNOWN_ISSUES) +targets=$(UPSET_TARGETS))

throughput: build-top $(TOP_VECTORS)/throughput8.txt $(TOP_VECTORS)/throughput1.txt
	$(call TOP_RUN,throughput8 throughput1)

UNIT_TESTS += test-top
UNIT_TESTS += throughput

# Random and mixed traffic on seeds beyond those of make test, one run per goal, so that
# make -j2 soak runs two at a time, outside make test. The vector writer refuses a mixed
# seed on which some ladder step ends no read, so those seeds are left out of the list.
# Logs go to a folder of their own for each SIM_SEED.
SOAK_RANDOM_SEEDS := $(shell seq 4 20)
SOAK_MIX_SEEDS := 4 5 7 9 10 11 12 13 15 16 17 19 21 23 24
SOAK_TESTS := $(addprefix random,$(SOAK_RANDOM_SEEDS)) $(addprefix mix,$(SOAK_MIX_SEEDS))
SOAK_RUNS := $(addprefix soak-,$(SOAK_TESTS))

.PHONY: soak $(SOAK_RUNS)
soak: $(SOAK_RUNS)

$(SOAK_RUNS): soak-%: build-top $(TOP_VECTORS)/%.txt
	$(call TOP_RUN,$*,,+known_issues=$(TOP_KNOWN_ISSUES),$(TOP_BUILD)/runs_soak_seed$(SIM_SEED))

# Weighted engine shares while partition 0 sits in soft decode. The runs keep the share
# target apart from their other checks: a share below the target prints a TARGET MISSED
# line and counts in the closing target line, not in the passed and failed counts. The
# target run is part of make test, which prints its figure, and isolation-target fails
# while any partition misses the target.
ISOLATION_SCENARIOS := isolation_equal isolation_mask isolation_idle isolation_weight
ISOLATION_FIGURES := isolation_fixed
ISOLATION_TARGET_LINE := $(TOP_BUILD)/runs/isolation.log

.PHONY: isolation isolation-target isolation-scenarios isolation-fixed

# Print the target line of each run and fail once all are printed if any run missed
#   $(call TARGET_JUDGE,<target name>,<what the line counts>,<tests>)
define TARGET_JUDGE
	@missed=0; for test in $(3); do \
	  line=$$(grep -h '$(1) target met by' $(TOP_BUILD)/runs/$$test.log | tail -n 1); \
	  if [ -z "$$line" ]; then echo "$$test: no target line"; missed=1; continue; fi; \
	  echo "$$line"; \
	  grep -q '$(1) target met by [0-9]* $(2), missed by 0$$' <<< "$$line" \
	    || { echo "$$test: $(1) target missed"; missed=1; }; \
	done; [ $$missed -eq 0 ]
endef

isolation: build-top $(TOP_VECTORS)/isolation.txt
	$(call TOP_RUN,isolation)
	@grep -h 'isolation target met' $(ISOLATION_TARGET_LINE) \
	  || { echo "isolation: no target line"; exit 1; }

isolation-target: isolation
	$(call TARGET_JUDGE,isolation,partitions,isolation)

UNIT_TESTS += isolation

isolation-scenarios: build-top $(addprefix $(TOP_VECTORS)/,$(addsuffix .txt,$(ISOLATION_SCENARIOS)))
	$(call TOP_RUN,$(ISOLATION_SCENARIOS))
	$(call TARGET_JUDGE,isolation,partitions,$(ISOLATION_SCENARIOS))

isolation-fixed: build-top $(TOP_VECTORS)/isolation_fixed.txt
	$(call TOP_RUN,$(ISOLATION_FIGURES))

# The system model driven by the vectors of two isolation runs, compared with their breakdown
# tables, outside make test
ISOLATION_MODEL := isolation isolation_weight
.PHONY: isolation-model

isolation-model: $(addprefix $(TOP_VECTORS)/,$(addsuffix .txt,$(ISOLATION_MODEL)))
	$(PYTHON) model/simulate_isolation.py --vectors $^ --tables $(TOP_BUILD)/isolation \
	  --top $(TOP_BUILD)/runs

# The isolation run and the system model with event traces, compared phase by phase, outside
# make test. The model's comparison fails while it misses the top level, and the trace
# comparison still runs.
.PHONY: isolation-trace

isolation-trace: build-top $(TOP_VECTORS)/isolation.txt
	@mkdir -p $(TOP_BUILD)/isolation
	$(call TOP_RUN,isolation,,+trace=$(TOP_BUILD)/isolation/top_isolation.trace)
	@$(PYTHON) model/simulate_isolation.py --vectors $(TOP_VECTORS)/isolation.txt \
	  --tables $(TOP_BUILD)/isolation --top $(TOP_BUILD)/runs --trace; status=$$?; \
	  $(PYTHON) model/compare_traces.py --vectors $(TOP_VECTORS)/isolation.txt \
	  --top $(TOP_BUILD)/isolation/top_isolation.trace \
	  --model $(TOP_BUILD)/isolation/model_isolation.trace && exit $$status

# The weighted scenario over 40 windows on two seeds, judged as isolation-target, outside make
# test
ISOLATION_LONG_SEEDS := 1 2
ISOLATION_LONG_WINDOWS := 40
ISOLATION_LONG := $(addprefix isolation_long,$(ISOLATION_LONG_SEEDS))

.PHONY: isolation-long

$(TOP_VECTORS)/isolation_long%.txt: model/write_top_vectors.py model/pgh_model/*.py \
  dv/tests/cases/pgh_code_table.hex
	@mkdir -p $(TOP_VECTORS)
	$(PYTHON) model/write_top_vectors.py isolation_long --seed $* $@

isolation-long: build-top $(addprefix $(TOP_VECTORS)/,$(addsuffix .txt,$(ISOLATION_LONG)))
	$(call TOP_RUN,$(ISOLATION_LONG),,+windows=$(ISOLATION_LONG_WINDOWS) \
	  +judged_windows=$(ISOLATION_LONG_WINDOWS))
	$(call TARGET_JUDGE,isolation,partitions,$(ISOLATION_LONG))

# Upset campaign on the TMR registers and RAM arrays listed from the elaborated top. Each run
# ends its traffic once its trials are done. The two seeds of test-upset flip registers and
# share out the arrays for single-bit errors (+upset_shards=2), so that each array is
# covered once. A failure of a known issue that the README lists prints a KNOWN ISSUE line
# instead of failing. Remove a name from UPSET_KNOWN_ISSUES once its fix is in.
UPSET_SEEDS := 1 2
UPSET_FULL_SEEDS := 3 4 5 6 7 8 9 10
UPSET_TRIALS := 100
UPSET_FULL_TRIALS := 250
UPSET_COUNT := 256
UPSET_FULL_COUNT := 512
UPSET_WINDOW := 100000
UPSET_PLANE_WINDOW := 400000
UPSET_READ_WINDOW := 400000
UPSET_POLL := 8
UPSET_KNOWN_ISSUES :=
UPSET_KINDS := registers,singles
UPSET_ARGS := +targets=$(UPSET_TARGETS) +upset_window=$(UPSET_WINDOW) \
  +upset_plane_window=$(UPSET_PLANE_WINDOW) +upset_read_window=$(UPSET_READ_WINDOW) \
  +upset_poll=$(UPSET_POLL) +verilator+seed+$${test\#upset}
UPSET_FULL := $(TOP_BUILD)/vectors_upset_full

.PHONY: test-upset upset-full

$(UPSET_TARGETS): dv/top/list_upset_targets.py model/pgh_model/upset.py rtl/pgh_top.f \
  $(shell cat rtl/pgh_top.f 2>/dev/null)
	@mkdir -p $(TOP_BUILD)
	$(PYTHON) dv/top/list_upset_targets.py --verilator "$(VERILATOR)" rtl/pgh_top.f $@

$(TOP_VECTORS)/upset%.txt: model/write_top_vectors.py model/pgh_model/*.py dv/tests/cases/pgh_code_table.hex
	@mkdir -p $(TOP_VECTORS)
	$(PYTHON) model/write_top_vectors.py upset --seed $* --count $(UPSET_COUNT) $@

$(UPSET_FULL)/upset%.txt: model/write_top_vectors.py model/pgh_model/*.py dv/tests/cases/pgh_code_table.hex
	@mkdir -p $(UPSET_FULL)
	$(PYTHON) model/write_top_vectors.py upset --seed $* --count $(UPSET_FULL_COUNT) $@

test-upset: build-top $(UPSET_TARGETS) $(foreach seed,$(UPSET_SEEDS),$(TOP_VECTORS)/upset$(seed).txt)
	$(call TOP_RUN,$(addprefix upset,$(UPSET_SEEDS)),,$(UPSET_ARGS) +known_issues=$(UPSET_KNOWN_ISSUES) \
	  +upset_trials=$(UPSET_TRIALS) +upset_kinds=$(UPSET_KINDS) +upset_shards=2)

UNIT_TESTS += test-upset

# Larger seed count, every array and kind on every seed, outside make test
upset-full: build-top $(UPSET_TARGETS) $(foreach seed,$(UPSET_FULL_SEEDS),$(UPSET_FULL)/upset$(seed).txt)
	$(call TOP_RUN,$(addprefix upset,$(UPSET_FULL_SEEDS)),$(UPSET_FULL),$(UPSET_ARGS) \
	  +known_issues=$(UPSET_FULL_KNOWN_ISSUES) +upset_trials=$(UPSET_FULL_TRIALS))

# Double-bit trials alone, each RAM kind once over the two seeds of test-upset-doubles and
# every kind in every seed of the larger run. A failure of a known issue that the README
# lists prints a KNOWN ISSUE line instead of failing. Remove a name once its fix is in.
UPSET_DOUBLE_SEEDS := 1 2
UPSET_DOUBLE_FULL_SEEDS := 3 4 5 6
UPSET_DOUBLE_KNOWN_ISSUES :=
UPSET_DOUBLE_ARGS = $(UPSET_ARGS) +upset_kinds=doubles +known_issues=$(UPSET_DOUBLE_KNOWN_ISSUES)

# Join the known issues of both kinds for the larger run
UPSET_EMPTY :=
UPSET_SPACE := $(UPSET_EMPTY) $(UPSET_EMPTY)
UPSET_COMMA := ,
UPSET_FULL_KNOWN_ISSUES = $(subst $(UPSET_SPACE),$(UPSET_COMMA),$(strip $(UPSET_KNOWN_ISSUES) $(UPSET_DOUBLE_KNOWN_ISSUES)))

.PHONY: test-upset-doubles upset-doubles-full

test-upset-doubles: build-top $(UPSET_TARGETS) $(foreach seed,$(UPSET_DOUBLE_SEEDS),$(TOP_VECTORS)/upset$(seed).txt)
	$(call TOP_RUN,$(addprefix upset,$(UPSET_DOUBLE_SEEDS)),,$(UPSET_DOUBLE_ARGS) +upset_shards=2,$(TOP_BUILD)/runs_upset_doubles)

UNIT_TESTS += test-upset-doubles

upset-doubles-full: build-top $(UPSET_TARGETS) $(foreach seed,$(UPSET_DOUBLE_FULL_SEEDS),$(UPSET_FULL)/upset$(seed).txt)
	$(call TOP_RUN,$(addprefix upset,$(UPSET_DOUBLE_FULL_SEEDS)),$(UPSET_FULL),$(UPSET_DOUBLE_ARGS),$(TOP_BUILD)/runs_upset_doubles_full)

# Patrol at the largest budget beside full playback, with SRAM scrubbing on
SCRUB_PER_CHANNEL ?= 32

# The scrubbed RAM instances come from the table of the interface chapter
$(TOP_VECTORS)/scrub.txt: model/write_top_vectors.py model/pgh_model/*.py dv/tests/cases/pgh_code_table.hex \
  doc/interface.rst
	@mkdir -p $(TOP_VECTORS)
	$(PYTHON) model/write_top_vectors.py scrub --per-channel $(SCRUB_PER_CHANNEL) $@

# The run prints its throughput in every budget window, and a window below the target
# prints a TARGET MISSED line instead of failing a check. scrub-playback-target fails on it.
.PHONY: scrub-playback scrub-playback-target
scrub-playback: build-top $(TOP_VECTORS)/scrub.txt
	$(call TOP_RUN,scrub)
	@grep -h 'throughput target met' $(TOP_BUILD)/runs/scrub.log \
	  || { echo "scrub-playback: no target line"; exit 1; }

scrub-playback-target: scrub-playback
	$(call TARGET_JUDGE,throughput,windows,scrub)

UNIT_TESTS += scrub-playback
