# Channel unit test

CHAN_BUILD := $(BUILD)/chan

.PHONY: build-chan test-chan

$(CHAN_BUILD)/obj/tb_pgh_chan: $(shell cat rtl/pgh_chan.f) rtl/pgh_chan.f dv/chan/tb_pgh_chan.sv
	$(call VERILATE,$(CHAN_BUILD)/obj,tb_pgh_chan,syn/verilator_waivers.vlt --timescale 1ns/1ps \
	  -f rtl/pgh_chan.f dv/chan/tb_pgh_chan.sv)

build-chan: $(CHAN_BUILD)/obj/tb_pgh_chan

test-chan: build-chan
	$(CHAN_BUILD)/obj/tb_pgh_chan $(SIM_ARGS)

UNIT_TESTS += test-chan
