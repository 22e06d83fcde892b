# ============================================================================
# cd_swap.sby
# Word conservation across bank swaps, both block sizes
# ============================================================================

[tasks]
prove256
prove1024
cover256
cover1024

[options]
prove256: mode prove
prove256: depth 8
prove1024: mode prove
prove1024: depth 8
cover256: mode cover
cover256: depth 25
cover1024: mode cover
cover1024: depth 72

[engines]
smtbmc yices

[script]
plugin -i slang
prove256: read_slang --top bmj_cd_swap_formal -G POINTS=256 bmj_pkg.sv bmj_cd_pkg.sv bmj_cd_mult.sv bmj_cd_swap_formal.sv
cover256: read_slang --top bmj_cd_swap_formal -G POINTS=256 bmj_pkg.sv bmj_cd_pkg.sv bmj_cd_mult.sv bmj_cd_swap_formal.sv
prove1024: read_slang --top bmj_cd_swap_formal -G POINTS=1024 bmj_pkg.sv bmj_cd_pkg.sv bmj_cd_mult.sv bmj_cd_swap_formal.sv
cover1024: read_slang --top bmj_cd_swap_formal -G POINTS=1024 bmj_pkg.sv bmj_cd_pkg.sv bmj_cd_mult.sv bmj_cd_swap_formal.sv
prep -top bmj_cd_swap_formal
# Split the wide data registers into bits so that untagged lanes lose every
# reader, then narrow the multipliers to the tag width. Merging registers
# with equal inputs only removes differences in the first clock, which the
# harness spends in reset.
simplemap t:$dff t:$adff t:$aldff
opt_clean
opt_merge -share_all
wreduce
opt_clean

[files]
../../../rtl/pkg/bmj_pkg.sv
../../../rtl/cd/bmj_cd_pkg.sv
../../../rtl/cd/bmj_cd_mult.sv
bmj_cd_swap_formal.sv
