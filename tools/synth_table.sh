#!/usr/bin/env bash
# ============================================================================
# synth_table.sh
# Table of the unit summaries of make synth
# ============================================================================
# Usage: tools/synth_table.sh BUILD_DIR UNIT..
build=$1
shift
printf '%-11s %-15s %9s %8s %10s %8s %8s %8s %8s %6s %5s %6s %8s %8s %8s %8s %8s %8s %7s\n' \
  unit top cells regs area est_ps gs_ps sta_s_ps sta_h_ps syn_s sta_s rss_mb \
  in_s_ps out_s_ps thru_ps in_h_ps out_h_ps h_pre_ps h_bufs
for unit in "$@"; do
  if [ -s "$build/$unit/summary.txt" ]; then
    head -1 "$build/$unit/summary.txt"
  else
    printf '%-11s %s\n' "$unit" "no result"
  fi
done
