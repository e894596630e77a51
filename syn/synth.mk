# Gate-level synthesis and slow-corner timing (outside CI)

SYNTH_BUILD := $(BUILD)/synth
OPENROAD ?= openroad
PDK_ROOT ?= /opt/pdk
CLOCK_PERIOD_NS := 15.625
SYNTH_STDCELL_LIB := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
SYNTH_SRAM_LIBS := $(sort $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib))
SYNTH_TECH_LEF := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef/sg13g2_tech.lef
SYNTH_STDCELL_LEF := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef/sg13g2_stdcell.lef
SYNTH_SRAM_LEFS := $(sort $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_*.lef))

# The four engines are identical, so pgh_ldpc is built once and is a black box in the
# top's synthesis. Its timing run writes a timing model, to which the top's timing links
# the four engine instances.
SYNTH_UNITS_pgh_ldpc := pgh_ldpc_input pgh_ldpc_issue pgh_ldpc_app pgh_ldpc_check pgh_ldpc_queue \
  pgh_ldpc_update pgh_ldpc_hard pgh_ldpc_control
SYNTH_UNITS_pgh_top := pgh_rst_sync pgh_apb_split pgh_regs pgh_ladder pgh_chan pgh_chan_port \
  pgh_llr pgh_match pgh_bch_arb pgh_bch pgh_bch_syndrome pgh_bch_solver pgh_bch_chien pgh_bch_output \
  pgh_cpl pgh_scrub pgh_safe
SYNTH_LIST_pgh_ldpc := rtl/pgh_ldpc.f
SYNTH_LIST_pgh_top := rtl/pgh_top.f
SYNTH_BLACKBOX_pgh_top := pgh_ldpc
SYNTH_WRITES_MODEL_pgh_ldpc := 1
SYNTH_MODEL_pgh_top := pgh_ldpc

# The ladder alone, for a quick check of its paths with the port budgets of syn/pgh.sdc
SYNTH_UNITS_pgh_ladder :=
SYNTH_LIST_pgh_ladder := rtl/pgh_ladder.f

# The matcher alone, the same way
SYNTH_UNITS_pgh_match :=
SYNTH_LIST_pgh_match := rtl/pgh_match.f

SYNTH_TOPS := pgh_ldpc pgh_top pgh_ladder pgh_match

.PHONY: synth timed-pgh_ldpc $(addprefix synth-,$(SYNTH_TOPS)) $(addprefix netlist-,$(SYNTH_TOPS))
.PHONY: $(addprefix sta-,$(SYNTH_TOPS))

# Synthesize both netlists (side by side with make -j2) and time the engine as soon as its
# netlist is ready, then time the top, which links to the engine's model. A failing engine
# still lets the top be timed, and any failure fails the whole.
synth: netlist-pgh_top timed-pgh_ldpc
	@status=$$(cat $(SYNTH_BUILD)/pgh_ldpc.sta.status); \
	  $(MAKE) --no-print-directory sta-pgh_top || status=1; \
	  set -o pipefail; $(PYTHON) syn/synth_report.py $(SYNTH_BUILD)/pgh_ldpc $(SYNTH_BUILD)/pgh_top \
	  | tee $(SYNTH_BUILD)/report.txt || status=1; \
	  if [ "$$status" != 0 ]; then echo "synth: FAILED"; exit 1; fi

timed-pgh_ldpc: netlist-pgh_ldpc
	@$(MAKE) --no-print-directory sta-pgh_ldpc; echo $$? > $(SYNTH_BUILD)/pgh_ldpc.sta.status

$(addprefix synth-,$(SYNTH_TOPS)): synth-%: netlist-%
	@$(MAKE) --no-print-directory sta-$*

$(addprefix netlist-,$(SYNTH_TOPS)): netlist-%:
	@command -v $(YOSYS) > /dev/null || { echo "synth: $(YOSYS) not found"; exit 1; }
	@command -v $(OPENROAD) > /dev/null || { echo "synth: $(OPENROAD) not found"; exit 1; }
	@test -f $(SYNTH_STDCELL_LIB) || { echo "synth: $(SYNTH_STDCELL_LIB) not found"; exit 1; }
	@test -n "$(SYNTH_SRAM_LIBS)" || { echo "synth: no SRAM Liberty under $(PDK_ROOT)"; exit 1; }
	@test -n "$(SYNTH_SRAM_LEFS)" || { echo "synth: no SRAM LEF under $(PDK_ROOT)"; exit 1; }
	@mkdir -p $(SYNTH_BUILD)
	@echo "== synth $*: yosys (log in $(SYNTH_BUILD)/$*.yosys.log)"
	@SYNTH_TOP=$* SYNTH_LIST=$(SYNTH_LIST_$*) SYNTH_OUT=$(SYNTH_BUILD)/$* \
	  SYNTH_UNITS="$(SYNTH_UNITS_$*)" SYNTH_BLACKBOX="$(SYNTH_BLACKBOX_$*)" \
	  STDCELL_LIB=$(SYNTH_STDCELL_LIB) SRAM_LIBS="$(SYNTH_SRAM_LIBS)" CLOCK_PERIOD_NS=$(CLOCK_PERIOD_NS) \
	  TMPDIR=$${TMPDIR:-/tmp} $(YOSYS) -q -l $(SYNTH_BUILD)/$*.yosys.log -c syn/synth.tcl > /dev/null \
	  || { tail -20 $(SYNTH_BUILD)/$*.yosys.log; echo "synth $*: yosys FAILED"; exit 1; }
	@echo "== synth $*: TMR copies in the netlist"
	@$(PYTHON) syn/synth_tmr.py $(SYNTH_BUILD)/$*.tmr.rtlil $(SYNTH_BUILD)/$*.v > $(SYNTH_BUILD)/$*.tmr.txt; \
	  status=$$?; cat $(SYNTH_BUILD)/$*.tmr.txt; exit $$status

# Time a netlist again without synthesizing it
# A unit with a model connects the model's pins bit by bit in a copy of the netlist. The
# model must be newer than the netlist it was made from.
$(addprefix sta-,$(SYNTH_TOPS)): sta-%:
	@command -v $(OPENROAD) > /dev/null || { echo "synth: $(OPENROAD) not found"; exit 1; }
	@test -f $(SYNTH_BUILD)/$*.v || { echo "synth: no netlist $(SYNTH_BUILD)/$*.v"; exit 1; }
	@rm -f $(addprefix $(SYNTH_BUILD)/$*.,sta.v sta.log paths.txt endpoints.txt failing.txt checks.txt \
	  model_in.txt model_out.txt $(if $(SYNTH_WRITES_MODEL_$*),lib lef))
	@model=$(SYNTH_BUILD)/$(SYNTH_MODEL_$*); if [ -n "$(SYNTH_MODEL_$*)" ]; then \
	  test -f $$model.lib || { echo "synth $*: no timing model $$model.lib, run make sta-$(SYNTH_MODEL_$*)"; exit 1; }; \
	  test $$model.lib -nt $$model.v || { echo "synth $*: $$model.lib is older than $$model.v, run make sta-$(SYNTH_MODEL_$*)"; exit 1; }; \
	  $(PYTHON) syn/blackbox_stub.py --model $$model.lib $(SYNTH_BUILD)/$*.v $(SYNTH_MODEL_$*) $(SYNTH_BUILD)/$*.sta.v; \
	fi
	@echo "== synth $*: buffering and timing at $(CLOCK_PERIOD_NS) ns, slow corner"
	@SYNTH_TOP=$* SYNTH_OUT=$(SYNTH_BUILD)/$* STDCELL_LIB=$(SYNTH_STDCELL_LIB) \
	  SYNTH_NETLIST=$(SYNTH_BUILD)/$*$(if $(SYNTH_MODEL_$*),.sta).v \
	  SYNTH_MODEL_LIBS="$(if $(SYNTH_MODEL_$*),$(SYNTH_BUILD)/$(SYNTH_MODEL_$*).lib)" \
	  SYNTH_MODEL_CELL="$(SYNTH_MODEL_$*)" \
	  SYNTH_MODEL_OUT="$(if $(SYNTH_WRITES_MODEL_$*),$(SYNTH_BUILD)/$*.lib)" \
	  SRAM_LIBS="$(SYNTH_SRAM_LIBS)" TECH_LEF=$(SYNTH_TECH_LEF) STDCELL_LEF=$(SYNTH_STDCELL_LEF) \
	  SRAM_LEFS="$(SYNTH_SRAM_LEFS)" CLOCK_PERIOD_NS=$(CLOCK_PERIOD_NS) \
	  $(OPENROAD) -no_init -exit syn/sta.tcl > $(SYNTH_BUILD)/$*.sta.log 2>&1; \
	  status=$$?; grep -E '^(sta: |sta FAILED|worst slack|tns|unconstrained)' $(SYNTH_BUILD)/$*.sta.log; \
	  if [ $$status -ne 0 ]; then grep -q '^sta FAILED' $(SYNTH_BUILD)/$*.sta.log \
	  || tail -20 $(SYNTH_BUILD)/$*.sta.log; echo "synth $*: sta FAILED"; exit 1; fi

# Cells of the largest units by the blocks inside them, with every module kept
SYNTH_CELL_UNITS := pgh_ldpc pgh_llr pgh_ladder pgh_match pgh_regs

.PHONY: synth-cells $(addprefix synth-cells-,$(SYNTH_CELL_UNITS))

synth-cells: $(addprefix synth-cells-,$(SYNTH_CELL_UNITS))
	@$(PYTHON) syn/synth_report.py --blocks $(addprefix $(SYNTH_BUILD)/cells/,$(SYNTH_CELL_UNITS)) \
	  | tee $(SYNTH_BUILD)/cells/report.txt

$(addprefix synth-cells-,$(SYNTH_CELL_UNITS)): synth-cells-%:
	@command -v $(YOSYS) > /dev/null || { echo "synth: $(YOSYS) not found"; exit 1; }
	@mkdir -p $(SYNTH_BUILD)/cells
	@echo "== synth-cells $*: yosys (log in $(SYNTH_BUILD)/cells/$*.yosys.log)"
	@SYNTH_TOP=$* SYNTH_LIST=rtl/$*.f SYNTH_OUT=$(SYNTH_BUILD)/cells/$* STDCELL_LIB=$(SYNTH_STDCELL_LIB) \
	  SRAM_LIBS="$(SYNTH_SRAM_LIBS)" $(YOSYS) -q -l $(SYNTH_BUILD)/cells/$*.yosys.log -c syn/synth_cells.tcl \
	  > /dev/null || { tail -20 $(SYNTH_BUILD)/cells/$*.yosys.log; echo "synth-cells $*: yosys FAILED"; exit 1; }
	@$(PYTHON) syn/synth_report.py --blocks $(SYNTH_BUILD)/cells/$*

# Take the port budgets of the layout units from the timed netlists of make synth: the units
# and the blocks kept inside them from the top with the engine models, then the engine's
# blocks from the engine with its own ports at the budgets of the first pass
BUDGET_TABLE := syn/pnr/budgets.tsv
BUDGET_PIN_RESERVE_NS := 1.0
BUDGET_MODULES_pgh_top := pgh_chan_port pgh_bch_syndrome pgh_bch_solver pgh_bch_chien pgh_bch_output
BUDGET_NETLIST_pgh_top := $(SYNTH_BUILD)/pgh_top.sta.v
BUDGET_NETLIST_pgh_ldpc := $(SYNTH_BUILD)/pgh_ldpc.v

.PHONY: budgets budgets-pgh_top budgets-pgh_ldpc
budgets: budgets-pgh_top
	@$(MAKE) --no-print-directory budgets-pgh_ldpc

budgets-pgh_top budgets-pgh_ldpc: budgets-%:
	@test -f $(BUDGET_NETLIST_$*) || { echo "budgets: no netlist $(BUDGET_NETLIST_$*), run make synth"; exit 1; }
	@echo "== budgets $*: port budgets into $(BUDGET_TABLE) (log in $(SYNTH_BUILD)/$*.budgets.log)"
	@SYNTH_TOP=$* SYNTH_NETLIST=$(BUDGET_NETLIST_$*) BUDGET_TABLE=$(BUDGET_TABLE) \
	  BUDGET_DETAIL=$(SYNTH_BUILD)/$*.budgets.tsv BUDGET_MODULES="$(BUDGET_MODULES_$*)" \
	  BUDGET_UNITS="$(PNR_UNITS)" BUDGET_PIN_RESERVE_NS=$(BUDGET_PIN_RESERVE_NS) \
	  SYNTH_MODEL_LIBS="$(if $(SYNTH_MODEL_$*),$(SYNTH_BUILD)/$(SYNTH_MODEL_$*).lib)" \
	  STDCELL_LIB=$(SYNTH_STDCELL_LIB) SRAM_LIBS="$(SYNTH_SRAM_LIBS)" TECH_LEF=$(SYNTH_TECH_LEF) \
	  STDCELL_LEF=$(SYNTH_STDCELL_LEF) SRAM_LEFS="$(SYNTH_SRAM_LEFS)" CLOCK_PERIOD_NS=$(CLOCK_PERIOD_NS) \
	  $(OPENROAD) -no_init -exit syn/budgets.tcl > $(SYNTH_BUILD)/$*.budgets.log 2>&1 \
	  || { tail -20 $(SYNTH_BUILD)/$*.budgets.log; echo "budgets $*: FAILED"; exit 1; }
	@grep '^budgets:' $(SYNTH_BUILD)/$*.budgets.log
