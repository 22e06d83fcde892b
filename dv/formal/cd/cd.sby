# ============================================================================
# cd.sby
# Bank swap proof of the small build
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc

[script]
plugin -i slang
read_slang --top bmj_cd_formal bmj_pkg.sv bmj_cd_pkg.sv bmj_sincos_rom.sv bmj_cd_coef.sv bmj_cd_mult.sv bmj_cd_formal.sv
prep -top bmj_cd_formal

[files]
../../../rtl/pkg/bmj_pkg.sv
../../../rtl/cd/bmj_cd_pkg.sv
../../../rtl/cd/bmj_sincos_rom.sv
../../../rtl/cd/bmj_cd_coef.sv
../../../rtl/cd/bmj_cd_mult.sv
bmj_cd_formal.sv
