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

# The four engines are identical, so pgh_ldpc is built once and is a black box in the top
SYNTH_UNITS_pgh_ldpc := pgh_ldpc_input pgh_ldpc_issue pgh_ldpc_app pgh_ldpc_check pgh_ldpc_queue \
  pgh_ldpc_update pgh_ldpc_hard pgh_ldpc_control
SYNTH_UNITS_pgh_top := pgh_rst_sync pgh_apb_split pgh_regs pgh_ladder pgh_chan pgh_llr pgh_match \
  pgh_bch_arb pgh_bch pgh_cpl pgh_scrub pgh_safe
SYNTH_LIST_pgh_ldpc := rtl/pgh_ldpc.f
SYNTH_LIST_pgh_top := rtl/pgh_top.f
SYNTH_BLACKBOX_pgh_top := pgh_ldpc

# The ladder alone, for a quick check of its paths with a third of the period at its ports
SYNTH_UNITS_pgh_ladder :=
SYNTH_LIST_pgh_ladder := rtl/pgh_ladder.f

# The matcher alone, the same way
SYNTH_UNITS_pgh_match :=
SYNTH_LIST_pgh_match := rtl/pgh_match.f

.PHONY: synth synth-pgh_ldpc synth-pgh_top synth-pgh_ladder synth-pgh_match
.PHONY: sta-pgh_ldpc sta-pgh_top sta-pgh_ladder sta-pgh_match
synth: synth-pgh_ldpc synth-pgh_top
	@$(PYTHON) syn/synth_report.py $(SYNTH_BUILD)/pgh_ldpc $(SYNTH_BUILD)/pgh_top | tee $(SYNTH_BUILD)/report.txt

synth-pgh_ldpc synth-pgh_top synth-pgh_ladder synth-pgh_match: synth-%:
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
	@$(MAKE) --no-print-directory sta-$*

# Time a netlist again without synthesizing it
sta-pgh_ldpc sta-pgh_top sta-pgh_ladder sta-pgh_match: sta-%:
	@command -v $(OPENROAD) > /dev/null || { echo "synth: $(OPENROAD) not found"; exit 1; }
	@test -f $(SYNTH_BUILD)/$*.v || { echo "synth: no netlist $(SYNTH_BUILD)/$*.v"; exit 1; }
	@echo "== synth $*: buffering and timing at $(CLOCK_PERIOD_NS) ns, slow corner"
	@SYNTH_TOP=$* SYNTH_OUT=$(SYNTH_BUILD)/$* STDCELL_LIB=$(SYNTH_STDCELL_LIB) \
	  SRAM_LIBS="$(SYNTH_SRAM_LIBS)" TECH_LEF=$(SYNTH_TECH_LEF) STDCELL_LEF=$(SYNTH_STDCELL_LEF) \
	  SRAM_LEFS="$(SYNTH_SRAM_LEFS)" CLOCK_PERIOD_NS=$(CLOCK_PERIOD_NS) \
	  $(OPENROAD) -no_init -exit syn/sta.tcl > $(SYNTH_BUILD)/$*.sta.log 2>&1 \
	  || { tail -20 $(SYNTH_BUILD)/$*.sta.log; echo "synth $*: sta FAILED"; exit 1; }
	@grep -E '^(worst slack|tns)' $(SYNTH_BUILD)/$*.sta.log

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
