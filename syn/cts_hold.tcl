# ============================================================================
# cts_hold.tcl
# Port delay and timing repair after the clock tree
# ============================================================================

# ----------------------------------------------------------------------------
# Minimum input delay of the data ports
# ----------------------------------------------------------------------------
# The launching register of a neighbouring unit is taken to see this unit's
# own smallest clock latency at the fast corner (see the SDC's ports). The
# flow's repair after the clock tree is skipped (SKIP_CTS_REPAIR_TIMING) so
# that every repair below sees the new delay.
sta::redirect_string_begin
report_clock_latency -corner BC -clock clk -digits 1
set latency_text [sta::redirect_string_end]
set latencies {}
foreach {line early} [regexp -all -inline -line {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+latency\s*$} \
                        $latency_text] {
  lappend latencies $early
}
if {![llength $latencies]} {
  error "cts_hold: no clock latency of clk at the fast corner"
}
set insertion_min [tcl::mathfunc::min {*}$latencies]

set data_ports [get_ports -filter "direction == input && name != clk && name != rst_n" *]
set port_delays {}
foreach port $data_ports {
  dict set port_delays [format %.3f [get_property $port arrival_min]] 1
}
if {[dict size $port_delays] > 1} {
  error "cts_hold: data ports differ in minimum input delay: [dict keys $port_delays]"
}
if {[dict size $port_delays] == 1} {
  set port_min [lindex [dict keys $port_delays] 0]
  set_input_delay -clock clk -min [expr {$port_min + $insertion_min}] $data_ports
  puts [format "cts_hold: minimum input delay %.1f + %.1f ps on %d ports" \
          $port_min $insertion_min [llength $data_ports]]
}

# ----------------------------------------------------------------------------
# Setup and hold repair
# ----------------------------------------------------------------------------
# A register or RAM macro that loads straight from a port can still need a
# buffer chain on its input, because the macros add 50 ps of hold of their
# own. The flow caps its hold buffers at a fifth of the cell count, so hold
# repair runs again here, in passes and without the cap, until it is met at
# both corners. The cells are legalized after it.
repair_timing_helper

set hold_margin $::env(HOLD_SLACK_MARGIN)
set hold_passes 4

for {set pass 0} {$pass < $hold_passes && [worst_slack -min] < $hold_margin} {incr pass} {
  repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 100 \
    -warn_on_max_buffer_count -verbose
}
puts [format "cts_hold: %d passes, worst hold slack %.1f" $pass [worst_slack -min]]

detailed_placement
check_placement -verbose
