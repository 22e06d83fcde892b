# ============================================================================
# pilot.sby
# Exact delay of the disabled pilot unit, bounded
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 28

[engines]
smtbmc yices

[script]
plugin -i slang
bmc: read_slang --top bmj_pilot_formal --blackboxed-module bmj_pilot_scan --blackboxed-module bmj_pilot_track bmj_pkg.sv bmj_pilot_pkg.sv bmj_delay.sv bmj_delay_ctl.sv bmj_sincos_rom.sv bmj_pilot_scan_tree.sv bmj_pilot_scan.sv bmj_pilot_cordic.sv bmj_pilot_track.sv bmj_pilot_ctrl.sv bmj_pilot_phase.sv bmj_foe_rotate.sv bmj_pilot_rotate.sv bmj_pilot_data_delay_model.sv bmj_pilot.sv bmj_pilot_formal.sv
cover: read_slang --top bmj_pilot_formal --blackboxed-module bmj_pilot_scan --blackboxed-module bmj_pilot_track -D PILOT_FORMAL_ENABLE_FREE bmj_pkg.sv bmj_pilot_pkg.sv bmj_delay.sv bmj_delay_ctl.sv bmj_sincos_rom.sv bmj_pilot_scan_tree.sv bmj_pilot_scan.sv bmj_pilot_cordic.sv bmj_pilot_track.sv bmj_pilot_ctrl.sv bmj_pilot_phase.sv bmj_foe_rotate.sv bmj_pilot_rotate.sv bmj_pilot_data_delay_model.sv bmj_pilot.sv bmj_pilot_formal.sv
hierarchy -top bmj_pilot_formal
cutpoint -blackbox -noscopeinfo
proc
flatten
opt -fast
opt_clean
prep -top bmj_pilot_formal

[files]
../../../rtl/pkg/bmj_pkg.sv
../../../rtl/pilot/bmj_pilot_pkg.sv
../../../rtl/common/bmj_delay.sv
../../../rtl/common/bmj_delay_ctl.sv
../../../rtl/cd/bmj_sincos_rom.sv
../../../rtl/pilot/bmj_pilot_scan_tree.sv
../../../rtl/pilot/bmj_pilot_scan.sv
../../../rtl/pilot/bmj_pilot_cordic.sv
../../../rtl/pilot/bmj_pilot_track.sv
../../../rtl/pilot/bmj_pilot_ctrl.sv
../../../rtl/pilot/bmj_pilot_phase.sv
../../../rtl/foe/bmj_foe_rotate.sv
../../../rtl/pilot/bmj_pilot_rotate.sv
../../../rtl/pilot/bmj_pilot.sv
bmj_pilot_data_delay_model.sv
bmj_pilot_formal.sv
