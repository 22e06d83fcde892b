# ============================================================================
# gls_synth.tcl
# Unit synthesis for netlist simulation, thread count capped
# ============================================================================
# Words: threads=N, then the words of synth.tcl

set threads 2
set words {}
foreach word $argv {
  if {[regexp {^threads=([0-9]+)$} $word -> count]} {
    set threads $count
  } else {
    lappend words $word
  }
}
set argv $words

# synth.tcl sets its own count, which is held to the cap here
rename set_thread_count gls_set_thread_count
proc set_thread_count {count} {
  gls_set_thread_count [expr {min($count, $::threads)}]
}
source tools/synth.tcl
