# ============================================================================
# seq.sby
# Original module against its mutated copy, from reset
# ============================================================================

[options]
mode {mode}
depth {depth}

[engines]
{engine}

[script]
plugin -i slang
read_slang --top {harness} {params} {files}
prep -top {harness}
flatten
{joins}
# Split the registers into bits and merge the copies wherever their inputs
# are the same. Registers without reset merge too, which gives both copies
# one power-up state.
memory_map
opt_clean
simplemap t:$dff t:$adff t:$aldff
opt_clean
opt_merge -share_all
opt -fast
wreduce
opt_clean

[files]
{copies}
