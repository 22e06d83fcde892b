rtl/pkg/bmj_pkg.sv
rtl/foe/bmj_foe_tables_pkg.sv
rtl/common/bmj_delay.sv
rtl/common/bmj_delay_ctl.sv
rtl/common/bmj_cordic_vec.sv
rtl/foe/bmj_foe_sincos.sv
rtl/foe/bmj_foe_rotate.sv
rtl/foe/bmj_foe_est.sv
rtl/foe/bmj_foe.sv
rtl/bps/bmj_bps_dist.sv
rtl/bps/bmj_bps_window_phase.sv
rtl/bps/bmj_bps_window.sv
rtl/bps/bmj_bps_argmin.sv
rtl/bps/bmj_bps_unwrap.sv
rtl/bps/bmj_bps.sv
rtl/fec/bmj_fec_framer.sv
