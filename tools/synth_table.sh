#!/usr/bin/env bash
# ============================================================================
# synth_table.sh
# Table of the unit summaries of make synth
# ============================================================================
# Usage: tools/synth_table.sh BUILD_DIR UNIT..
# Each row's state comes from unit_state.sh. Exits 1 unless every row passes.
build=$1
shift
printf '%-11s %-15s %9s %8s %10s %8s %8s %8s %8s %6s %5s %6s %8s %8s %8s %8s %8s %8s %7s %8s %8s %8s %8s %-10s %s\n' \
  unit top cells regs area est_ps gs_ps sta_s_ps sta_h_ps syn_s sta_s rss_mb \
  in_s_ps out_s_ps thru_ps in_h_ps out_h_ps h_pre_ps h_bufs rec_ps rem_ps clr_s_ps clr_h_ps \
  state digest
bad=0
for unit in "$@"; do
  read -r state digest < <(tools/unit_state.sh synth "$unit" "$build")
  if [ ! -s "$build/$unit/summary.txt" ] && [ "$state" != undigested ]; then
    state=missing
  fi
  [ "$state" = pass ] || bad=1
  if [ ! -s "$build/$unit/summary.txt" ]; then
    printf '%-11s %-15s %s\n' "$unit" "no result" "$state $digest"
  else
    printf '%s %-10s %s\n' "$(head -1 "$build/$unit/summary.txt")" "$state" "$digest"
  fi
done
exit $bad
