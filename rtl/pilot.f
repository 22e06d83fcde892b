rtl/pkg/bmj_pkg.sv
rtl/pilot/bmj_pilot_pkg.sv
rtl/common/bmj_delay.sv
rtl/common/bmj_delay_ctl.sv
-f rtl/macros.f
rtl/common/bmj_ram_out.sv
rtl/common/bmj_ram_1r1w.sv
rtl/cd/bmj_sincos_rom.sv
rtl/pilot/bmj_pilot_scan_tree.sv
rtl/pilot/bmj_pilot_scan.sv
rtl/pilot/bmj_pilot_cordic.sv
rtl/pilot/bmj_pilot_track.sv
rtl/pilot/bmj_pilot_ctrl.sv
rtl/pilot/bmj_pilot_phase.sv
rtl/foe/bmj_foe_rotate.sv
rtl/pilot/bmj_pilot_rotate.sv
rtl/pilot/bmj_pilot_data_delay.sv
rtl/pilot/bmj_pilot.sv
