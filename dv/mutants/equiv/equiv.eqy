# ============================================================================
# equiv.eqy
# Original module against its mutated copy
# ============================================================================

# Only ports and register outputs keep their names. Every register is then a
# cut point, so each partition holds one register stage and they stay few.
[gold]
read_slang --top {top} {params} {gold}
prep -top {top}
rename -hide w:* i:* %d o:* %d t:$*dff* %co:+[Q] w:* %i %d

[gate]
read_slang --top {top} {params} {gate}
prep -top {top}
rename -hide w:* i:* %d o:* %d t:$*dff* %co:+[Q] w:* %i %d

# Unbounded proof of every partition, so an undecided one fails. The sat
# strategy is not used because it passed partitions holding a register
# without finding a base-case model, a non-equivalent one included.
[strategy prove]
use sby
engine abc pdr
