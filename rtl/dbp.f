rtl/pkg/bmj_pkg.sv
rtl/dbp/bmj_dbp_pkg.sv
rtl/common/bmj_delay.sv
rtl/common/bmj_delay_ctl.sv
rtl/adc/bmj_sum_tree.sv
rtl/cd/bmj_sincos_rom.sv
rtl/dbp/bmj_dbp_filter.sv
rtl/dbp/bmj_dbp_mean.sv
rtl/dbp/bmj_dbp_phase.sv
rtl/dbp/bmj_dbp_rotate.sv
rtl/dbp/bmj_dbp.sv
