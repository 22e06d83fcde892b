rtl/pkg/bmj_pkg.sv
rtl/pilot/bmj_pilot_pkg.sv
rtl/fft/bmj_fft_twiddle_pkg.sv
rtl/fft/bmj_fft_pkg.sv
rtl/cd/bmj_cd_pkg.sv
rtl/mimo/bmj_mimo_pkg.sv
rtl/foe/bmj_foe_tables_pkg.sv
rtl/est/bmj_est_pkg.sv
rtl/dbp/bmj_dbp_pkg.sv
rtl/top/bmj_build_pkg.sv
rtl/regs/bmj_apb_regs_pkg.sv
rtl/regs/bmj_apb_regs_counter.sv
rtl/regs/bmj_apb_regs_shadow.sv
rtl/regs/bmj_apb_regs_page.sv
rtl/regs/bmj_apb_regs.sv
rtl/common/bmj_delay.sv
rtl/common/bmj_delay_ctl.sv
rtl/common/bmj_cordic_vec.sv
rtl/fft/bmj_fft_stage.sv
rtl/fft/bmj_fft_commutator.sv
rtl/fft/bmj_fft_twiddle.sv
rtl/fft/bmj_fft.sv
rtl/framer/bmj_os_framer.sv
rtl/framer/bmj_os_discard.sv
rtl/dbp/bmj_dbp_filter.sv
rtl/dbp/bmj_dbp_mean.sv
rtl/dbp/bmj_dbp_phase.sv
rtl/dbp/bmj_dbp_rotate.sv
rtl/dbp/bmj_dbp.sv
rtl/cd/bmj_sincos_rom.sv
rtl/cd/bmj_cd_coef.sv
rtl/cd/bmj_cd_mult.sv
rtl/adc/bmj_sum_tree.sv
rtl/adc/bmj_adc_deskew.sv
rtl/adc/bmj_adc_dc.sv
rtl/adc/bmj_adc_pol.sv
rtl/adc/bmj_adc_pol_loop.sv
rtl/adc/bmj_adc_if.sv
rtl/ted/bmj_ted_corr.sv
rtl/ted/bmj_ted_loop.sv
rtl/ted/bmj_ted.sv
rtl/farrow/bmj_farrow_coef.sv
rtl/farrow/bmj_farrow_path.sv
rtl/farrow/bmj_farrow.sv
rtl/mimo/bmj_mimo_filter_slice.sv
rtl/mimo/bmj_mimo_filter.sv
rtl/mimo/bmj_mimo_ctrl.sv
rtl/mimo/bmj_mimo_grad_delay.sv
rtl/mimo/bmj_mimo_error.sv
rtl/mimo/bmj_mimo_gradient.sv
rtl/mimo/bmj_mimo_taps.sv
rtl/mimo/bmj_mimo.sv
rtl/foe/bmj_foe_sincos.sv
rtl/foe/bmj_foe_rotate.sv
rtl/foe/bmj_foe_est.sv
rtl/foe/bmj_foe.sv
rtl/pilot/bmj_pilot_scan_tree.sv
rtl/pilot/bmj_pilot_scan.sv
rtl/pilot/bmj_pilot_cordic.sv
rtl/pilot/bmj_pilot_track.sv
rtl/pilot/bmj_pilot_ctrl.sv
rtl/pilot/bmj_pilot_phase.sv
rtl/pilot/bmj_pilot_rotate.sv
rtl/pilot/bmj_pilot_data_delay.sv
rtl/pilot/bmj_pilot.sv
rtl/bps/bmj_bps_dist.sv
rtl/bps/bmj_bps_window_phase.sv
rtl/bps/bmj_bps_window.sv
rtl/bps/bmj_bps_argmin.sv
rtl/bps/bmj_bps_unwrap.sv
rtl/bps/bmj_bps.sv
rtl/fec/bmj_fec_framer.sv
-f rtl/macros.f
rtl/common/bmj_ram_out.sv
rtl/common/bmj_ram_sp.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_delay_ram.sv
rtl/est/bmj_est_capture.sv
rtl/est/bmj_est_sched.sv
rtl/est/bmj_est_coef.sv
rtl/est/bmj_est_select_add.sv
rtl/est/bmj_est_centroid.sv
rtl/est/bmj_est_cost.sv
rtl/est/bmj_est_engine.sv
rtl/est/bmj_est.sv
rtl/common/bmj_rst_sync.sv
rtl/common/bmj_sync_bit.sv
rtl/common/bmj_ch_reset.sv
rtl/top/bmj_channel.sv
rtl/top/bmj_cde_top.sv
