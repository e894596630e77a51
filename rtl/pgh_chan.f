rtl/pgh_pkg.sv
rtl/pgh_tmr_copy.sv
rtl/pgh_tmr_reg.sv
rtl/pgh_secded_enc.sv
rtl/pgh_secded_dec.sv
rtl/pgh_ram_encoder.sv
rtl/pgh_ram_decoder.sv
rtl/pgh_ram_sweep.sv
rtl/pgh_ram_array_1p.sv
rtl/pgh_ram_1p.sv
rtl/pgh_chan_port.sv
rtl/pgh_chan.sv
