rtl/chk/bmj_fft_chk.sv
rtl/chk/bmj_os_framer_chk.sv
rtl/chk/bmj_os_discard_chk.sv
dv/unit/fft/bmj_fft_tb_player.sv
dv/unit/fft/bmj_fft_tb_unit.sv
dv/unit/fft/bmj_fft_tb_chain.sv
dv/unit/fft/bmj_fft_tb.sv
