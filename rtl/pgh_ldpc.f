rtl/pgh_pkg.sv
rtl/pgh_tmr_copy.sv
rtl/pgh_tmr_reg.sv
rtl/pgh_rst_sync.sv
rtl/pgh_fifo.sv
rtl/pgh_secded_enc.sv
rtl/pgh_secded_dec.sv
rtl/pgh_ram_encoder.sv
rtl/pgh_ram_decoder.sv
rtl/pgh_ram_sweep.sv
rtl/pgh_ram_array_1p.sv
rtl/pgh_ram_array_1r1w.sv
rtl/pgh_ram_1p.sv
rtl/pgh_ram_1r1w.sv
rtl/pgh_ldpc_pkg.sv
rtl/pgh_ldpc_shifter.sv
rtl/pgh_ldpc_input.sv
rtl/pgh_ldpc_issue.sv
rtl/pgh_ldpc_app.sv
rtl/pgh_ldpc_check.sv
rtl/pgh_ldpc_queue.sv
rtl/pgh_ldpc_update.sv
rtl/pgh_ldpc_hard.sv
rtl/pgh_ldpc_control.sv
rtl/pgh_ldpc.sv
