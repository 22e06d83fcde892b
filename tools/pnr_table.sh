#!/usr/bin/env bash
# ============================================================================
# pnr_table.sh
# Table of the unit summaries of make pnr
# ============================================================================
# Usage: tools/pnr_table.sh BUILD_DIR UNIT..
# Each row's state comes from unit_state.sh. Exits 1 unless every row passes.
build=$1
shift
keys=(cells_synthesized cells_routed wiring_faults drc_faults setup_WC_ps hold_WC_ps setup_BC_ps
  hold_BC_ps clear_setup_WC_ps clear_hold_BC_ps eqcheck_exit synth_s layout_s eqcheck_s)
format='%-13s %9s %9s %6s %6s %8s %8s %8s %8s %8s %8s %4s %6s %6s %6s %-10s %s\n'
printf "$format" unit cells routed wiring drc setup_wc hold_wc setup_bc hold_bc clr_s_wc clr_h_bc eq \
  syn_s lay_s eq_s state digest
bad=0
for unit in "$@"; do
  summary=$build/$unit/pnr_summary.txt
  read -r state digest < <(tools/unit_state.sh pnr "$unit" "$build")
  [ "$state" = pass ] || bad=1
  values=()
  for key in "${keys[@]}"; do
    value=$(awk -v key="$key" '$1 == key {print $2}' "$summary" 2>/dev/null)
    values+=("${value:--}")
  done
  printf "$format" "$unit" "${values[@]}" "$state" "$digest"
done
exit $bad
