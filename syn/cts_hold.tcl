# ============================================================================
# cts_hold.tcl
# Hold repair after the clock tree without a buffer cap
# ============================================================================
# A register or RAM macro that loads straight from a port misses hold by
# about the clock tree's delay, because the port's minimum delay counts from
# an ideal clock edge. The macros add 50 ps of hold of their own. Such units
# need a chain of buffers on nearly every input, far more than the flow's
# own repair adds before it stops at a fifth of the cell count. The repair
# is run again here, in passes, until hold is met at both corners, and the
# cells are legalized after it.
set hold_margin $::env(HOLD_SLACK_MARGIN)
set hold_passes 4

for {set pass 0} {$pass < $hold_passes && [worst_slack -min] < $hold_margin} {incr pass} {
  repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 100 \
    -warn_on_max_buffer_count -verbose
}
puts [format "cts_hold: %d passes, worst hold slack %.1f" $pass [worst_slack -min]]

detailed_placement
check_placement -verbose
