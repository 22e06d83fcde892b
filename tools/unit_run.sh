#!/usr/bin/env bash
# ============================================================================
# unit_run.sh
# Run or reuse one unit's synthesis or layout
# ============================================================================
# Usage: tools/unit_run.sh synth|pnr UNIT BUILD_DIR
# A passed result whose digest equals that of the current tree is reused and
# said so. Otherwise the unit runs (synth_unit.sh or pnr_unit.sh), and a
# synthesis row then drops its netlists, which no later step reads.
set -euo pipefail
step=$1
unit=$2
build=$3
result=$build/$unit/${step}_result.txt

read -r state digest < <(tools/unit_state.sh "$step" "$unit" "$build")
if [ "$state" = pass ]; then
  echo "$step $unit: reused the passed result of digest $digest, written $(date -u -r "$result" '+%F %H:%M') UTC"
  exit 0
fi

echo "$step $unit: running for digest $digest"
status=0
tools/${step}_unit.sh "$unit" "$build" || status=$?
if [ "$step" = synth ]; then
  rm -rf "$build/$unit/stages" "$build/$unit"/netlist*.v
fi
exit $status
