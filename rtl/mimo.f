rtl/pkg/bmj_pkg.sv
rtl/mimo/bmj_mimo_pkg.sv
rtl/common/bmj_delay_ctl.sv
-f rtl/macros.f
rtl/common/bmj_ram_out.sv
rtl/common/bmj_ram_1r1w.sv
rtl/cd/bmj_sincos_rom.sv
rtl/mimo/bmj_mimo_filter_slice.sv
rtl/mimo/bmj_mimo_filter.sv
rtl/mimo/bmj_mimo_ctrl.sv
rtl/mimo/bmj_mimo_grad_delay.sv
rtl/mimo/bmj_mimo_error.sv
rtl/mimo/bmj_mimo_gradient.sv
rtl/mimo/bmj_mimo_taps.sv
rtl/mimo/bmj_mimo.sv
