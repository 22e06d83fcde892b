# ============================================================================
# check_ready.ys
# pready takes the block's reset through flops only
# ============================================================================
# Run from the repository root. Every assertion stops the run with an error.

read_slang -f rtl/regs.f --top bmj_apb_regs -G NUM_CHANNELS=4 -G FFT_POINTS=1024 -G DISP_MAX=50000
proc
flatten
opt_clean

# Both ports exist, and the reset reaches flops
select -assert-count 1 w:rst_n
select -assert-count 1 w:pready
select -assert-min 1 w:rst_n %co1 t:$aldff t:$adff %u %i

# No path of gates leads from the reset to pready
select -assert-none w:rst_n %coe* w:pready %i

# pready is formed from the synchronizer's copy of the release
select -assert-count 1 w:sync_released %coe* w:pready %i
