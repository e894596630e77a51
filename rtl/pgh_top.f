rtl/pgh_pkg.sv
rtl/pgh_ladder_pkg.sv
rtl/pgh_ldpc_pkg.sv
rtl/pgh_bch_pkg.sv
rtl/pgh_cpl_pkg.sv
rtl/pgh_regs_pkg.sv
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
rtl/pgh_ladder_arbiter.sv
rtl/pgh_ladder_admit.sv
rtl/pgh_ladder_queues.sv
rtl/pgh_ladder_events.sv
rtl/pgh_ladder.sv
rtl/pgh_chan_port.sv
rtl/pgh_chan.sv
rtl/pgh_llr_quota.sv
rtl/pgh_llr_load.sv
rtl/pgh_llr.sv
rtl/pgh_match_argmax.sv
rtl/pgh_match_core.sv
rtl/pgh_match.sv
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
rtl/pgh_gf_mul.sv
rtl/pgh_gf_const_mul.sv
rtl/pgh_bch_syndrome.sv
rtl/pgh_bch_solver.sv
rtl/pgh_bch_chien.sv
rtl/pgh_bch_output.sv
rtl/pgh_bch.sv
rtl/pgh_bch_arb.sv
rtl/pgh_cpl_source.sv
rtl/pgh_cpl_writer.sv
rtl/pgh_cpl_retire.sv
rtl/pgh_cpl.sv
rtl/pgh_regs_apply.sv
rtl/pgh_regs_fetch.sv
rtl/pgh_regs_partition.sv
rtl/pgh_regs.sv
rtl/pgh_scrub_patrol.sv
rtl/pgh_scrub_refresh.sv
rtl/pgh_scrub.sv
rtl/pgh_apb_target.sv
rtl/pgh_apb_split.sv
rtl/pgh_safe.sv
rtl/pgh_top.sv
