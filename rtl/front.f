rtl/pkg/bmj_pkg.sv
rtl/common/bmj_delay.sv
rtl/common/bmj_delay_ctl.sv
rtl/adc/bmj_sum_tree.sv
rtl/adc/bmj_adc_deskew.sv
rtl/adc/bmj_adc_dc.sv
rtl/adc/bmj_adc_pol.sv
rtl/adc/bmj_adc_pol_loop.sv
rtl/adc/bmj_adc_if.sv
rtl/common/bmj_cordic_vec.sv
rtl/ted/bmj_ted_corr.sv
rtl/ted/bmj_ted_loop.sv
rtl/ted/bmj_ted.sv
rtl/farrow/bmj_farrow_coef.sv
rtl/farrow/bmj_farrow_path.sv
rtl/farrow/bmj_farrow.sv
