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
rtl/pgh_bch_pkg.sv
rtl/pgh_gf_mul.sv
rtl/pgh_gf_const_mul.sv
rtl/pgh_bch_syndrome.sv
rtl/pgh_bch_solver.sv
rtl/pgh_bch_chien.sv
rtl/pgh_bch_output.sv
rtl/pgh_bch.sv
rtl/pgh_bch_arb.sv
