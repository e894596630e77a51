rtl/pgh_pkg.sv
rtl/pgh_tmr_copy.sv
rtl/pgh_tmr_reg.sv
rtl/pgh_fifo.sv
rtl/pgh_secded_enc.sv
rtl/pgh_secded_dec.sv
rtl/pgh_ram_encoder.sv
rtl/pgh_ram_decoder.sv
rtl/pgh_ram_sweep.sv
rtl/pgh_ram_array_1r1w.sv
rtl/pgh_ram_1r1w.sv
rtl/pgh_ladder_pkg.sv
rtl/pgh_ladder_arbiter.sv
rtl/pgh_ladder_admit.sv
rtl/pgh_ladder_queues.sv
rtl/pgh_ladder_events.sv
rtl/pgh_ladder.sv
