#!/usr/bin/env bash
# ============================================================================
# unit_state.sh
# State of a unit's synthesis or layout result
# ============================================================================
# Usage: tools/unit_state.sh synth|pnr UNIT BUILD_DIR
# Prints the state and the digest of the current tree. The state is pass,
# fail, stale (the result's digest is not the current one, or an input
# changed during its run), unfinished (a pass without the run's summary),
# missing, or undigested where an input of the current tree is missing.
# Exits 1 unless the state is pass.
step=$1
unit=$2
build=$3
result=$build/$unit/${step}_result.txt

if ! digest=$(tools/unit_digest.sh "$step" "$unit"); then
  echo "undigested none"
  exit 1
fi
state=missing
if [ -f "$result" ]; then
  state=$(awk '$1 == "status" {print $2}' "$result")
  state=${state:-unread}
  grep -qx "digest $digest" "$result" || state=stale
  # A run ended by a signal still writes its result from the exit trap, so a
  # pass also needs the summary that only a finished run writes
  summary=$build/$unit/summary.txt
  [ "$step" = synth ] || summary=$build/$unit/pnr_summary.txt
  [ "$state" != pass ] || [ -s "$summary" ] || state=unfinished
fi
echo "$state $digest"
[ "$state" = pass ]
