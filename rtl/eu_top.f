eu_pkg.sv
eu_acq_pkg.sv
eu_stream_if.sv
eu_front_ctrl_if.sv
eu_frame_if.sv
eu_acq_if.sv
eu_acq_corr_if.sv
eu_cir_if.sv
eu_fp_res_if.sv
eu_fp_scan_if.sv
eu_rx_time_if.sv
eu_tx_if.sv
eu_tap_rd_if.sv
eu_reg_bus_if.sv
eu_sts_if.sv
eu_sts_ref_if.sv
eu_sts_rd_if.sv
eu_relay_if.sv
eu_sts_time_if.sv
eu_sts_ring_if.sv
eu_csr_if.sv
eu_range_if.sv
eu_round_if.sv
eu_fifo_if.sv
eu_sync.sv
eu_ram_1r1w.sv
eu_ram_sp.sv
eu_regs_pkg.sv
eu_regs_apb_if.sv
eu_regs_cfg.sv
eu_regs_ctrl.sv
eu_regs_status.sv
eu_regs_tap.sv
eu_regs_range.sv
eu_regs.sv
eu_sincos_rom.sv
eu_front_coef_rom.sv
eu_front_dc.sv
eu_front_agc.sv
eu_front_interp.sv
eu_front_derot.sv
eu_rx_front.sv
eu_acq_recip.sv
eu_acq_cordic.sv
eu_acq_mag.sv
eu_acq_common.sv
eu_acq_corr.sv
eu_acq_search.sv
eu_acq_cfo.sv
eu_acq_rake.sv
eu_acq_early.sv
eu_acq.sv
eu_sfd_timebase.sv
eu_sfd_detect.sv
eu_sfd_boundary.sv
eu_sfd_ctrl.sv
eu_sfd_sts.sv
eu_sfd_offset.sv
eu_sfd.sv
eu_loop_cordic.sv
eu_loop_scale.sv
eu_loop_fit_acc.sv
eu_loop_fit_solve.sv
eu_loop_fit.sv
eu_loop_regs.sv
eu_loop_gain.sv
eu_loop_smooth.sv
eu_loop_feed.sv
eu_loop_frame.sv
eu_loop.sv
eu_pcir_acc.sv
eu_pcir_corr.sv
eu_pcir_taps.sv
eu_pcir.sv
eu_div_iter.sv
eu_fp_power.sv
eu_fp_copy.sv
eu_fp_arb.sv
eu_fp_noise.sv
eu_fp_scan.sv
eu_fp_stream.sv
eu_fp_peak.sv
eu_fp_prienc.sv
eu_fp_floor.sv
eu_fp_code_sidelobe.sv
eu_fp_nbr.sv
eu_fp_interp.sv
eu_fp.sv
eu_sts_corr_align.sv
eu_sts_corr_fifo.sv
eu_sts_corr_seq.sv
eu_sts_corr_acc.sv
eu_sts_corr_ref.sv
eu_sts_corr_rd.sv
eu_sts_corr.sv
eu_relay_pkg.sv
eu_relay_calc.sv
eu_relay_scan.sv
eu_relay.sv
eu_tsr.sv
eu_tsr_mul.sv
eu_tsr_range_alu.sv
eu_tsr_range.sv
eu_sts_aes_sbox.sv
eu_sts_aes_key.sv
eu_sts_aes_round.sv
eu_sts_aes.sv
eu_sts_gen.sv
eu_sts_regs.sv
eu_result_fifo.sv
eu_round_sched.sv
eu_round_record.sv
eu_round.sv
eu_tx_seq.sv
eu_top.sv
