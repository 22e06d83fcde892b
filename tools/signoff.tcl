# ============================================================================
# signoff.tcl
# laypnr checks of a routed unit at both corners
# ============================================================================
# Environment: RESULTS (the flow's results folder), OUT, WC_LIBS, BC_LIBS,
# TECH_LEF_FILE, SC_LEF_FILE. Reads the routed design with its extracted
# parasitics and writes OUT/signoff.txt.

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
close $summary

report_checks -path_delay max -corner WC -format end -group_count 5 > $::env(OUT)/signoff_setup.txt
report_checks -path_delay min -corner BC -format end -group_count 5 > $::env(OUT)/signoff_hold.txt
