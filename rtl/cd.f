rtl/pkg/bmj_pkg.sv
rtl/cd/bmj_cd_pkg.sv
rtl/cd/bmj_sincos_rom.sv
rtl/cd/bmj_cd_coef.sv
rtl/cd/bmj_cd_mult.sv
