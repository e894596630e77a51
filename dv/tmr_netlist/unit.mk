# TMR netlist upset test

IVERILOG ?= iverilog
VVP ?= vvp
TMR_NETLIST_BUILD := $(BUILD)/tmr_netlist
TMR_NETLIST := $(TMR_NETLIST_BUILD)/pgh_tmr_netlist.v
TMR_NETLIST_JSON := $(TMR_NETLIST_BUILD)/pgh_tmr_netlist.json
TMR_NETLIST_REGISTERS := u_control u_pointer u_settings u_flag

.PHONY: test-tmr-netlist

# Synthesize flat to generic gates; the script fails on a wrong flop count
$(TMR_NETLIST): syn/tmr_netlist.ys syn/pgh_tmr_netlist.sv rtl/pgh_tmr_copy.sv rtl/pgh_tmr_reg.sv \
    rtl/pgh_assert.svh
	@command -v $(YOSYS) > /dev/null || { echo "tmr netlist: $(YOSYS) not found"; exit 1; }
	@mkdir -p $(TMR_NETLIST_BUILD)
	@rm -f $@ $(TMR_NETLIST_JSON)
	@echo "== tmr netlist: synthesizing"
	@$(YOSYS) -q -l $(TMR_NETLIST_BUILD)/synth.log \
	  -p "script syn/tmr_netlist.ys; write_verilog -noexpr -noattr $@.tmp; write_json $(TMR_NETLIST_JSON)" \
	  > /dev/null 2>&1 \
	  || { grep -E -A3 'ERROR' $(TMR_NETLIST_BUILD)/synth.log; echo "tmr netlist: synthesis FAILED"; exit 1; }
	@grep -E '^ +[0-9]+ +\$$_DFF_' $(TMR_NETLIST_BUILD)/synth.log | tail -n 2
	@mv $@.tmp $@

# Find the flop of each copy bit by name in the netlist
$(TMR_NETLIST_BUILD)/flops.svh: $(TMR_NETLIST) dv/tmr_netlist/flop_map.py
	$(PYTHON) dv/tmr_netlist/flop_map.py --netlist $(TMR_NETLIST_JSON) --top pgh_tmr_netlist \
	  --instance u_dut --registers $(TMR_NETLIST_REGISTERS) --out $@

$(TMR_NETLIST_BUILD)/tb_pgh_tmr_netlist.vvp: $(TMR_NETLIST) $(TMR_NETLIST_BUILD)/flops.svh \
    dv/tmr_netlist/tb_pgh_tmr_netlist.sv
	@command -v $(IVERILOG) > /dev/null || { echo "tmr netlist: $(IVERILOG) not found"; exit 1; }
	$(IVERILOG) -g2012 -o $@ -I $(TMR_NETLIST_BUILD) -s tb_pgh_tmr_netlist \
	  $$($(YOSYS)-config --datdir)/simcells.v $(TMR_NETLIST) dv/tmr_netlist/tb_pgh_tmr_netlist.sv

test-tmr-netlist: $(TMR_NETLIST_BUILD)/tb_pgh_tmr_netlist.vvp
	@echo "== tmr netlist: running"
	@set -o pipefail; timeout 300 $(VVP) -n $< $(if $(SEED),+seed=$(SEED)) 2>&1 \
	  | tee $(TMR_NETLIST_BUILD)/sim.log
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TMR_NETLIST_BUILD)/sim.log > $(TMR_NETLIST_BUILD)/result.txt \
	  || { echo "tmr netlist: no result line"; exit 1; }
	@grep -q ' 0 failed$$' $(TMR_NETLIST_BUILD)/result.txt
UNIT_TESTS += test-tmr-netlist
