# ============================================================================
# dbp.sby
# Exact delay of the disabled backpropagation unit, eight samples
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 17

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang --top bmj_dbp_formal bmj_pkg.sv bmj_dbp_pkg.sv bmj_delay.sv bmj_delay_ctl.sv bmj_sum_tree.sv bmj_sincos_rom.sv bmj_dbp_filter.sv bmj_dbp_mean.sv bmj_dbp_phase.sv bmj_dbp_rotate.sv bmj_dbp.sv bmj_dbp_formal.sv
prep -top bmj_dbp_formal

[files]
../../../rtl/pkg/bmj_pkg.sv
../../../rtl/dbp/bmj_dbp_pkg.sv
../../../rtl/common/bmj_delay.sv
../../../rtl/common/bmj_delay_ctl.sv
../../../rtl/adc/bmj_sum_tree.sv
../../../rtl/cd/bmj_sincos_rom.sv
../../../rtl/dbp/bmj_dbp_filter.sv
../../../rtl/dbp/bmj_dbp_mean.sv
../../../rtl/dbp/bmj_dbp_phase.sv
../../../rtl/dbp/bmj_dbp_rotate.sv
../../../rtl/dbp/bmj_dbp.sv
bmj_dbp_formal.sv
