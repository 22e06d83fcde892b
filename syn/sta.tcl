# ============================================================================
# sta.tcl
# Setup or hold of a synthesized netlist at one corner
# ============================================================================
# Environment: STA_NETLIST, STA_TOP, STA_SDC, STA_OUT, STA_CORNER (slow or
# fast) and STA_LIBS. Clocks are ideal and wires carry no load, as before
# placement. The slow corner is timed for setup, the fast one for hold.

set corner $::env(STA_CORNER)
set out    $::env(STA_OUT)
if {$corner eq "slow"} {
  set check max
} else {
  set check min
}

set_thread_count [expr {[info exists ::env(STA_THREADS)] ? $::env(STA_THREADS) : 8}]
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# ----------------------------------------------------------------------------
# Worst slack
# ----------------------------------------------------------------------------
set summary [open $out/sta_${corner}.txt w]
puts $summary [format "worst_%s_ps %.1f" $check [worst_slack -$check]]
puts $summary [format "total_negative_%s_ps %.1f" $check [total_negative_slack -$check]]
close $summary

# ----------------------------------------------------------------------------
# Paths
# ----------------------------------------------------------------------------
report_checks -path_delay $check -group_path_count 40 -endpoint_path_count 1 \
  -format end > $out/sta_${corner}_ends.txt
report_checks -path_delay $check -group_path_count 3 -fields {fanout} \
  -digits 1 > $out/sta_${corner}_paths.txt
