# ============================================================================
# est.sby
# Estimator scheduler grant bound, small sizes
# ============================================================================

[tasks]
prove2
prove3
prove4
cover
cover4

[options]
prove2: mode prove
prove3: mode prove
prove4: mode prove
cover: mode cover
cover: depth 40
cover4: mode cover
cover4: depth 50

[engines]
prove2: abc pdr
prove3: abc pdr
prove4: abc pdr
cover: smtbmc
cover4: smtbmc

[script]
plugin -i slang
prove2: read_slang --top bmj_est_formal -G NUM_CHANNELS=2 bmj_est_sched.sv bmj_est_formal.sv
prove3: read_slang --top bmj_est_formal -G NUM_CHANNELS=3 bmj_est_sched.sv bmj_est_formal.sv
prove4: read_slang --top bmj_est_formal -G NUM_CHANNELS=4 bmj_est_sched.sv bmj_est_formal.sv
cover: read_slang --top bmj_est_formal -G NUM_CHANNELS=3 bmj_est_sched.sv bmj_est_formal.sv
cover4: read_slang --top bmj_est_formal -G NUM_CHANNELS=4 bmj_est_sched.sv bmj_est_formal.sv
prep -top bmj_est_formal
async2sync

[files]
../../../rtl/est/bmj_est_sched.sv
bmj_est_formal.sv
