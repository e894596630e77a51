# Channel unit test

CHAN_BUILD := $(BUILD)/chan

.PHONY: build-chan test-chan

$(CHAN_BUILD)/obj/Vtb_pgh_chan: $(shell cat rtl/pgh_chan.f) rtl/pgh_chan.f dv/chan/tb_pgh_chan.sv
	@mkdir -p $(CHAN_BUILD)
	$(VERILATOR) $(VERILATOR_FLAGS) syn/verilator_waivers.vlt --timescale 1ns/1ps \
	  --top-module tb_pgh_chan -f rtl/pgh_chan.f dv/chan/tb_pgh_chan.sv -Mdir $(CHAN_BUILD)/obj

build-chan: $(CHAN_BUILD)/obj/Vtb_pgh_chan

test-chan: build-chan
	$(CHAN_BUILD)/obj/Vtb_pgh_chan

UNIT_TESTS += test-chan
