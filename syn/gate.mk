# Gate-level checks of the make synth netlists (outside CI)

GATE_BUILD := $(SYNTH_BUILD)/gate
IVERILOG ?= iverilog
VVP ?= vvp
GATE_CELL_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_SRAM_MODELS := dv/sram/pgh_sram_models.sv
GATE_RESULT = grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(1) | tail -n 1 | grep -q ' 0 failed$$'
# Give each unit of the top a wrapper, but no block that synthesis keeps apart inside a
# unit, because the unit's wrapper already holds that block's netlist modules and a second
# copy would define them twice
GATE_UNITS := pgh_ldpc pgh_rst_sync pgh_apb_split pgh_regs pgh_ladder pgh_chan pgh_llr pgh_match \
  pgh_bch_arb pgh_bch pgh_cpl pgh_scrub pgh_safe
GATE_PARAMETERS_pgh_apb_split := NumWindows
GATE_PARAMETERS_pgh_scrub := NumRams Scrubbed

.PHONY: gate-reset gate-reset-units gate-reset-top gate-reset-top-tied gate-flops gate-top gate-top-rest $(addprefix gate-top-,$(GATE_UNITS))

# Put each unit's netlist behind the ports of its RTL module
GATE_WRAPPERS_pgh_top := $(foreach unit,$(filter-out pgh_ldpc,$(GATE_UNITS)) pgh_top,$(GATE_BUILD)/units/$(unit).v)

$(GATE_BUILD)/units/pgh_ldpc.v: $(SYNTH_BUILD)/pgh_ldpc.v syn/gate_unit.py
$(GATE_WRAPPERS_pgh_top): $(GATE_BUILD)/units/%.v: $(SYNTH_BUILD)/pgh_top.v syn/gate_unit.py

$(GATE_BUILD)/units/pgh_ldpc.v $(GATE_WRAPPERS_pgh_top):
	@mkdir -p $(@D)
	@$(PYTHON) syn/gate_unit.py --unit $(basename $(@F)) --parameters "$(GATE_PARAMETERS_$(basename $(@F)))" \
	  --output $@ $<

# Start every flop and macro from X, hold every input low but the clock and the reset, and
# fail on an unknown control output in the cycles after reset
define GATE_RESET
	@command -v $(IVERILOG) > /dev/null || { echo "gate-reset: $(IVERILOG) not found"; exit 1; }
	@mkdir -p $(GATE_BUILD)/reset_$(1)
	@$(PYTHON) syn/gate_reset.py --output $(GATE_BUILD)/reset_$(1)/tb_gate_reset.v --units "$(2)" $(3)
	@echo "== gate-reset $(1): compiling with Icarus"
	@$(IVERILOG) -g2012 -gno-specify -s tb_gate_reset -o $(GATE_BUILD)/reset_$(1)/tb_gate_reset.vvp \
	  $(GATE_BUILD)/reset_$(1)/tb_gate_reset.v $(3) $(GATE_SRAM_MODELS) \
	  $(GATE_CELL_MODELS)/sg13g2_stdcell.v $(GATE_CELL_MODELS)/sg13g2_udp.v \
	  > $(GATE_BUILD)/reset_$(1)/compile.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/reset_$(1)/compile.log; echo "gate-reset $(1): compile FAILED"; exit 1; }
	@echo "== gate-reset $(1): running"
	@set -o pipefail; $(VVP) -n $(GATE_BUILD)/reset_$(1)/tb_gate_reset.vvp 2>&1 \
	  | tee $(GATE_BUILD)/reset_$(1)/sim.log
	@$(call GATE_RESULT,$(GATE_BUILD)/reset_$(1)/sim.log) || { echo "gate-reset $(1): FAILED"; exit 1; }
endef

gate-reset: gate-reset-units gate-reset-top

gate-reset-units: $(foreach unit,$(GATE_UNITS),$(GATE_BUILD)/units/$(unit).v)
	$(call GATE_RESET,units,$(GATE_UNITS),$^)

gate-reset-top: $(GATE_BUILD)/units/pgh_top.v $(GATE_BUILD)/units/pgh_ldpc.v
	$(call GATE_RESET,top,pgh_top,$^)

# Run the rest of the top with every engine output held low, where the Icarus compile of
# four engine netlists (about 2.6 GB each) does not fit in memory
$(GATE_BUILD)/units/pgh_ldpc_tied.v: $(SYNTH_BUILD)/pgh_top.v syn/blackbox_stub.py
	@mkdir -p $(@D)
	@$(PYTHON) syn/blackbox_stub.py --tie-low $< pgh_ldpc $@

gate-reset-top-tied: $(GATE_BUILD)/units/pgh_top.v $(GATE_BUILD)/units/pgh_ldpc_tied.v
	$(call GATE_RESET,top_tied,pgh_top,$^)

# Run the top-level testbench with one unit netlist in place of its RTL. Verilator does not
# drive the delayed inputs of the timing checks in the cell models, so the copy of the
# models takes the inputs themselves. It also mis-evaluates their sequential UDPs, so the
# copy instantiates the flops and latches of syn/gate_flops.sv in their place. Each flop
# takes RESET_B itself, so that the flops on one reset net share one Verilator trigger
# instead of one each behind the inverter of their cell.
GATE_TOP_TEST ?= smoke
GATE_TOP_FLAGS = $(TOP_FLAGS) +define+PGH_SRAM_MACROS +define+PGH_GATE_LEVEL -Wno-SPECIFYIGN \
  --vpi syn/verilator_waivers.vlt dv/top/tb_waivers.vlt

gate-top: $(addprefix gate-top-,$(GATE_UNITS))

# Build and run without coverage, so that the points of every cell instance stay out of
# the merged coverage data
$(addprefix gate-top-,$(GATE_UNITS) rest) $(GATE_BUILD)/flops/passed: COVERAGE_FLAGS :=
$(addprefix gate-top-,$(GATE_UNITS) rest) $(GATE_BUILD)/flops/passed: COVERAGE_ARGS :=

$(GATE_BUILD)/sg13g2_stdcell_sim.v: $(GATE_CELL_MODELS)/sg13g2_stdcell.v syn/gate.mk
	@mkdir -p $(GATE_BUILD)
	sed -e 's/delayed_//g' -e 's/^\(\s*ihp_dff_r (.*\), int_fwire_r, \(xcr_0);\)$$/\1, RESET_B, \2/' \
	  -e 's/^\(\s*\)ihp_\(dff_r\|dff_sr_1\|latch\|latch_r\) (/\1pgh_gate_\2 u_state (/' $< > $@
	@grep -q '^\s*ihp_\(dff\|latch\)' $@ && { rm -f $@; echo "gate-top: a storage UDP is left in $@"; exit 1; } || true
	@grep -q 'pgh_gate_dff_r .*int_fwire_r' $@ && { rm -f $@; echo "gate-top: a flop is left on its inverted reset in $@"; exit 1; } || true

# Check the flop models on chains of cells before any top-level build trusts them
$(GATE_BUILD)/flops/passed: $(GATE_BUILD)/sg13g2_stdcell_sim.v syn/gate_flops.sv dv/gate/tb_gate_flops.sv
	@rm -f $@
	$(call VERILATE,$(GATE_BUILD)/flops/obj,tb_gate_flops,-Wno-SPECIFYIGN -Wno-DECLFILENAME \
	  $(GATE_BUILD)/sg13g2_stdcell_sim.v syn/gate_flops.sv $(GATE_CELL_MODELS)/sg13g2_udp.v \
	  dv/gate/tb_gate_flops.sv)
	@set -o pipefail; $(GATE_BUILD)/flops/obj/tb_gate_flops $(SIM_ARGS) 2>&1 | tee $(GATE_BUILD)/flops/sim.log
	@$(call GATE_RESULT,$(GATE_BUILD)/flops/sim.log) || { echo "gate-flops: FAILED"; exit 1; }
	@touch $@

gate-flops: $(GATE_BUILD)/flops/passed

# Run the top-level testbench with the netlists of some units in place of their RTL, and
# print the peak memory and time of its Verilator run
#   $(call GATE_TOP,<run name>,<units>)
define GATE_TOP
	@for unit in $(2); do grep -qx "rtl/$$unit.sv" rtl/pgh_top.f \
	  || { echo "gate-top: rtl/$$unit.sv is not in rtl/pgh_top.f"; exit 1; }; done
	@mkdir -p $(GATE_BUILD)/top_$(1)
	@grep -vxF $(foreach unit,$(2),-e rtl/$(unit).sv) rtl/pgh_top.f > $(GATE_BUILD)/top_$(1)/pgh_top.f
	$(call VERILATE,$(GATE_BUILD)/top_$(1)/obj,tb_pgh_top,$(GATE_TOP_FLAGS) \
	  -f $(GATE_BUILD)/top_$(1)/pgh_top.f $(foreach unit,$(2),$(GATE_BUILD)/units/$(unit).v) \
	  $(GATE_SRAM_MODELS) $(GATE_BUILD)/sg13g2_stdcell_sim.v syn/gate_flops.sv \
	  $(GATE_CELL_MODELS)/sg13g2_udp.v $(TOP_MODELS) $(TOP_UPSET) $(TOP_WRITERS) $(TOP_CHECKERS) \
	  dv/top/tb_pgh_top.sv)
	@awk -F': ' '/Maximum resident/ { peak = $$2 / 1048576 } /Elapsed/ { time = $$2 } \
	  END { printf "gate-top $(1): Verilator peak %.1f GB, %s elapsed\n", peak, time }' \
	  $(GATE_BUILD)/top_$(1)/verilate.time
	@echo "== gate-top $(1): $(GATE_TOP_TEST)"
	@set -o pipefail; $(GATE_BUILD)/top_$(1)/obj/tb_pgh_top $(SIM_ARGS) +dir=$(TOP_VECTORS) \
	  +tests=$(GATE_TOP_TEST) 2>&1 | tee $(GATE_BUILD)/top_$(1)/sim.log | grep -E 'passed|FAIL|watchdog'
	@$(call GATE_RESULT,$(GATE_BUILD)/top_$(1)/sim.log) || { echo "gate-top $(1): FAILED"; exit 1; }
endef

# Time the Verilator run of each of these builds, but not of the flop check they wait for
GATE_VERILATOR := $(VERILATOR)
$(addprefix gate-top-,$(GATE_UNITS) rest): private VERILATOR = /usr/bin/time -v \
  -o $(GATE_BUILD)/top_$(@:gate-top-%=%)/verilate.time $(GATE_VERILATOR)

$(addprefix gate-top-,$(GATE_UNITS)): gate-top-%: $(GATE_BUILD)/units/%.v $(GATE_BUILD)/flops/passed \
  $(TOP_VECTORS)/$(GATE_TOP_TEST).txt
	$(call GATE_TOP,$*,$*)

# Every unit of the top as a netlist, with the engines in RTL
gate-top-rest: $(foreach unit,$(filter-out pgh_ldpc,$(GATE_UNITS)),$(GATE_BUILD)/units/$(unit).v) \
  $(GATE_BUILD)/flops/passed $(TOP_VECTORS)/$(GATE_TOP_TEST).txt
	$(call GATE_TOP,rest,$(filter-out pgh_ldpc,$(GATE_UNITS)))
