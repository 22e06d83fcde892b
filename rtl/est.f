rtl/pkg/bmj_pkg.sv
rtl/fft/bmj_fft_twiddle_pkg.sv
rtl/fft/bmj_fft_pkg.sv
rtl/cd/bmj_cd_pkg.sv
rtl/est/bmj_est_pkg.sv
rtl/common/bmj_delay.sv
rtl/common/bmj_delay_ctl.sv
rtl/fft/bmj_fft_stage.sv
rtl/fft/bmj_fft_commutator.sv
rtl/fft/bmj_fft_twiddle.sv
rtl/fft/bmj_fft.sv
rtl/cd/bmj_sincos_rom.sv
-f rtl/macros.f
rtl/common/bmj_ram_out.sv
rtl/common/bmj_ram_sp.sv
rtl/est/bmj_est_capture.sv
rtl/est/bmj_est_sched.sv
rtl/est/bmj_est_coef.sv
rtl/common/bmj_cordic_vec.sv
rtl/est/bmj_est_select_add.sv
rtl/est/bmj_est_centroid.sv
rtl/est/bmj_est_cost.sv
rtl/est/bmj_est_engine.sv
rtl/est/bmj_est.sv
