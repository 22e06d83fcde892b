# ============================================================================
# est.sby
# Estimator scheduler grant bound, small sizes
# ============================================================================

[tasks]
prove2
prove3
cover

[options]
prove2: mode prove
prove3: mode prove
cover: mode cover
cover: depth 40

[engines]
prove2: abc pdr
prove3: abc pdr
cover: smtbmc

[script]
plugin -i slang
prove2: read_slang --top bmj_est_formal -G NUM_CHANNELS=2 bmj_est_sched.sv bmj_est_formal.sv
prove3: read_slang --top bmj_est_formal -G NUM_CHANNELS=3 bmj_est_sched.sv bmj_est_formal.sv
cover: read_slang --top bmj_est_formal -G NUM_CHANNELS=3 bmj_est_sched.sv bmj_est_formal.sv
prep -top bmj_est_formal
async2sync

[files]
../../../rtl/est/bmj_est_sched.sv
bmj_est_formal.sv
