# ============================================================================
# sta.tcl
# Setup or hold of a synthesized netlist at one corner
# ============================================================================
# Environment: STA_NETLIST, STA_TOP, STA_SDC, STA_OUT, STA_CORNER (slow or
# fast) and STA_LIBS. Clocks are ideal and wires carry no load, as before
# placement. The slow corner is timed for setup, the fast one for hold.
#
# A RAM macro's hold time (50 ps in its one view) is longer than a flip-flop's
# clock-to-output time at the fast corner, so a register that drives a macro
# pin misses hold until layout pads the path. With STA_REPAIR set and the
# LEF views in STA_LEFS, the fast corner runs the hold repair of layout on the
# netlist before it reports, and writes the padded netlist for the slow
# corner.
#
# The reset has no buffer tree before placement, so recovery and removal are
# left out of the data checks that decide the row, and are reported on their
# own at the end of the summary. Layout times them in full. Paths through the
# set and clear pins are data paths and decide the row, and their worst slack
# is also reported on its own.

set corner $::env(STA_CORNER)
set out    $::env(STA_OUT)
if {$corner eq "slow"} {
  set check max
} else {
  set check min
}

set_thread_count [expr {[info exists ::env(STA_THREADS)] ? $::env(STA_THREADS) : 4}]
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
set repair [expr {[info exists ::env(STA_REPAIR)] && $corner eq "fast"}]
if {$repair} {
  foreach lef $::env(STA_LEFS) {
    read_lef $lef
  }
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)
if {!$sta_preset_clear_arcs_enabled} {
  error "sta.tcl: the constraints leave the set and clear arcs untimed"
}
set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Hold repair
# ----------------------------------------------------------------------------
# Same barred cells as synthesis and the platform's layout
if {$repair} {
  set hold_before [worst_slack -min]
  set cells_before [llength [get_cells *]]
  set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
  repair_timing -hold
  set hold_buffers [expr {[llength [get_cells *]] - $cells_before}]
  write_verilog $out/netlist_hold.v
}

# ----------------------------------------------------------------------------
# Worst slack
# ----------------------------------------------------------------------------
set summary [open $out/sta_${corner}.txt w]
puts $summary [format "worst_%s_ps %.1f" $check [worst_slack -$check]]
puts $summary [format "total_negative_%s_ps %.1f" $check [total_negative_slack -$check]]
if {$repair} {
  puts $summary [format "worst_min_before_repair_ps %.1f" $hold_before]
  puts $summary "hold_buffers $hold_buffers"
}

# Port paths, so that a path between two units can be checked from the rows
# of both. A group without paths is written as none.
proc group_slack {check from to} {
  set worst none
  foreach path_end [find_timing_paths -path_delay $check -from $from -to $to \
                      -group_path_count 1 -endpoint_path_count 1] {
    set slack [get_property $path_end slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq "none"} {
    return none
  }
  return [format %.1f $worst]
}
set port_inputs [get_ports -filter "direction == input && name != clk && name != rst_n" *]
puts $summary "input_register_${check}_ps [group_slack $check $port_inputs \
  [all_registers -data_pins]]"
puts $summary "register_output_${check}_ps [group_slack $check [all_registers -clock_pins] \
  [all_outputs]]"
puts $summary "input_output_${check}_ps [group_slack $check $port_inputs [all_outputs]]"

# Paths through the set and clear pins, which the constraints turn on. A
# unit without asynchronous pins writes none.
set async_pins [all_registers -async_pins]
set clear_worst none
if {[llength $async_pins]} {
  foreach path_end [find_timing_paths -path_delay $check -through $async_pins \
                      -group_path_count 1 -endpoint_path_count 1] {
    set slack [get_property $path_end slack]
    if {$clear_worst eq "none" || $slack < $clear_worst} {
      set clear_worst $slack
    }
  }
}
if {$clear_worst ne "none"} {
  set clear_worst [format %.1f $clear_worst]
}
puts $summary "clear_${check}_ps $clear_worst"
close $summary

# ----------------------------------------------------------------------------
# Paths
# ----------------------------------------------------------------------------
report_checks -path_delay $check -group_path_count 40 -endpoint_path_count 1 \
  -format end > $out/sta_${corner}_ends.txt
report_checks -path_delay $check -group_path_count 3 -fields {fanout} \
  -digits 1 > $out/sta_${corner}_paths.txt
if {[llength $async_pins]} {
  report_checks -path_delay $check -through $async_pins -group_path_count 3 -fields {fanout} \
    -digits 1 > $out/sta_${corner}_clear.txt
}

# ----------------------------------------------------------------------------
# Recovery and removal
# ----------------------------------------------------------------------------
# Recovery at the slow corner, removal at the fast one, from any start. A
# unit without asynchronous pins writes none.
set sta_recovery_removal_checks_enabled 1
set async_worst none
if {[llength $async_pins]} {
  foreach path_end [find_timing_paths -path_delay $check -to $async_pins \
                      -group_path_count 1 -endpoint_path_count 1] {
    set slack [get_property $path_end slack]
    if {$async_worst eq "none" || $slack < $async_worst} {
      set async_worst $slack
    }
  }
  report_checks -path_delay $check -to $async_pins -group_path_count 3 -fields {fanout} \
    -digits 1 > $out/sta_${corner}_async.txt
}
if {$async_worst ne "none"} {
  set async_worst [format %.1f $async_worst]
}
set summary [open $out/sta_${corner}.txt a]
puts $summary "async_${check}_ps $async_worst"
close $summary
