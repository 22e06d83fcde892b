rtl/pkg/bmj_pkg.sv
rtl/fft/bmj_fft_twiddle_pkg.sv
rtl/fft/bmj_fft_pkg.sv
rtl/common/bmj_delay.sv
rtl/common/bmj_delay_ctl.sv
rtl/fft/bmj_fft_stage.sv
rtl/fft/bmj_fft_commutator.sv
rtl/fft/bmj_fft_twiddle.sv
rtl/fft/bmj_fft.sv
rtl/framer/bmj_os_framer.sv
rtl/framer/bmj_os_discard.sv
