# ============================================================================
# synth.tcl
# gatesyn script for one unit at the slow corner
# ============================================================================
# Words: top=T list=F.f out=DIR sdc=C.sdc.. lib=L.. lef=L.. param=N=V..
#        box=MODULE.. [stages=1] [threads=N]

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
set libs   {}
set sdcs   {}
set lefs   {}
set params {}
set boxes  {}
set stages 0
set threads 4
foreach word $argv {
  regexp {^([a-z]+)=(.*)$} $word -> key value
  switch -- $key {
    top    { set top $value }
    list   { set file_list $value }
    out    { set out $value }
    sdc    { lappend sdcs $value }
    lib    { lappend libs $value }
    lef    { lappend lefs $value }
    param  { lappend params $value }
    box    { lappend boxes $value }
    stages { set stages $value }
    threads { set threads $value }
    default { error "synth.tcl: unknown word $word" }
  }
}
file mkdir $out

# Sources in list order, package first. A nested list (-f) is read in place,
# but for the macro models, whose Liberty cells stand in for them.
proc read_list {file_list} {
  set sources {}
  set handle [open $file_list r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      if {$nested ne "rtl/macros.f"} {
        lappend sources {*}[read_list $nested]
      }
    } else {
      lappend sources $line
    }
  }
  close $handle
  return $sources
}
set sources [read_list $file_list]

# ----------------------------------------------------------------------------
# Libraries and settings
# ----------------------------------------------------------------------------
foreach lib $libs {
  read_liberty $lib
}
foreach lef $lefs {
  read_lef $lef
}
# Same barred cells as the platform's own flow
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_thread_count $threads
set_design_rules -same_polarity

set rtl_options [list -top $top -ignore_assertions]
foreach param $params {
  lappend rtl_options -parameter $param
}
# A box is written without parameters, which netlist readers refuse
foreach box $boxes {
  lappend rtl_options -blackbox $box
}
if {[llength $boxes]} {
  lappend rtl_options -boxes_by_parameters
}
read_rtl {*}$rtl_options {*}$sources

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
foreach sdc $sdcs {
  read_sdc $sdc
}
if {$stages} {
  synthesize -stages $out/stages
} else {
  synthesize
}

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
write_netlist $out/netlist.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 40 -format end > $out/setup_ends.txt
report_checks > $out/setup_path.txt
