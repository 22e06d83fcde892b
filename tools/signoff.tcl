# ============================================================================
# signoff.tcl
# laypnr checks of a routed unit at both corners
# ============================================================================
# Environment: RESULTS (the flow's results folder), OUT, WC_LIBS, BC_LIBS,
# TECH_LEF_FILE, SC_LEF_FILE. Reads the routed design with its extracted
# parasitics and writes OUT/signoff.txt. The constraints must turn on the
# paths through set and clear pins, which are timed with the others and also
# reported on their own.

define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(RESULTS)/6_final.odb
read_sdc $::env(RESULTS)/6_final.sdc
read_spef $::env(RESULTS)/6_final.spef
if {!$sta_preset_clear_arcs_enabled} {
  error "signoff.tcl: the constraints leave the set and clear arcs untimed"
}

# ----------------------------------------------------------------------------
# Wiring and design rules
# ----------------------------------------------------------------------------
set wiring_faults [check_wiring]
drt::check_drc -output_file $::env(OUT)/signoff_drc.rpt
set drc_faults 0
if {[file exists $::env(OUT)/signoff_drc.rpt]} {
  set handle [open $::env(OUT)/signoff_drc.rpt r]
  set drc_faults [regexp -all -line {^violation type} [read $handle]]
  close $handle
}

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------
set summary [open $::env(OUT)/signoff.txt w]
puts $summary "wiring_faults $wiring_faults"
puts $summary "drc_faults $drc_faults"
foreach corner {WC BC} {
  puts $summary [format "setup_%s_ps %.1f" $corner [worst_slack -corner $corner -max]]
  puts $summary [format "hold_%s_ps %.1f" $corner [worst_slack -corner $corner -min]]
}

# Paths through set and clear pins, setup at the slow corner and hold at the
# fast one. Recovery and removal, which end at those pins, are in the group
# asynchronous and are left out here. A unit without such pins writes none.
set async_pins [all_registers -async_pins]
foreach {corner check name} {WC max clear_setup BC min clear_hold} {
  set worst none
  if {[llength $async_pins]} {
    foreach path_end [find_timing_paths -corner $corner -path_delay $check -through $async_pins \
                        -path_group clk -group_path_count 1 -endpoint_path_count 1] {
      set slack [get_property $path_end slack]
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  if {$worst ne "none"} {
    set worst [format %.1f $worst]
  }
  puts $summary "${name}_${corner}_ps $worst"
}
close $summary

report_checks -path_delay max -corner WC -format end -group_count 5 > $::env(OUT)/signoff_setup.txt
report_checks -path_delay min -corner BC -format end -group_count 5 > $::env(OUT)/signoff_hold.txt
if {[llength $async_pins]} {
  report_checks -path_delay max -corner WC -through $async_pins -path_group clk -group_path_count 3 \
    -fields {fanout} -digits 1 > $::env(OUT)/signoff_clear.txt
  report_checks -path_delay max -corner WC -through $async_pins -to [all_outputs] -path_group clk \
    -group_path_count 100000 -endpoint_path_count 1 -format end > $::env(OUT)/signoff_clear_outputs.txt
}
