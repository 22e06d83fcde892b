rtl/chk/bmj_adc_if_chk.sv
rtl/chk/bmj_apb_regs_chk.sv
rtl/chk/bmj_bps_chk.sv
rtl/chk/bmj_cd_chk.sv
rtl/chk/bmj_dbp_chk.sv
rtl/chk/bmj_channel_chk.sv
rtl/chk/bmj_est_chk.sv
rtl/chk/bmj_farrow_chk.sv
rtl/chk/bmj_fec_framer_chk.sv
rtl/chk/bmj_fft_chk.sv
rtl/chk/bmj_foe_chk.sv
rtl/chk/bmj_mimo_chk.sv
rtl/chk/bmj_mimo_grad_delay_chk.sv
rtl/chk/bmj_pilot_chk.sv
rtl/chk/bmj_pilot_data_delay_chk.sv
rtl/chk/bmj_os_discard_chk.sv
rtl/chk/bmj_os_framer_chk.sv
rtl/chk/bmj_ted_chk.sv
rtl/chk/bmj_ram_chk.sv
rtl/chk/bmj_ram_sp_chk.sv
rtl/chk/bmj_pilot_scan_chk.sv
