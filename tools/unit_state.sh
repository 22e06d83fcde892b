#!/usr/bin/env bash
# ============================================================================
# unit_state.sh
# State of a unit's synthesis or layout result
# ============================================================================
# Usage: tools/unit_state.sh synth|pnr UNIT BUILD_DIR
# Prints the state and the digest of the current tree. The state is pass,
# fail, stale (the result's digest is not the current one, or an input
# changed during its run), missing, or undigested where an input of the
# current tree is missing. Exits 1 unless the state is pass.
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
fi
echo "$state $digest"
[ "$state" = pass ]
