#!/usr/bin/env bash
# ============================================================================
# run.sh
# Runs the swap conservation proofs and covers, two at a time
# ============================================================================
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: run.sh BUILD_DIR" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${FORMAL_JOBS:-2}
tasks=(cover1024 prove1024 cover256 prove256)

# One invocation for all tasks, so they share one status database safely
cd "$here"
TMPDIR=/tmp sby -f -j "$jobs" --prefix "$build/cd_swap" cd_swap.sby "${tasks[@]}" \
  > "$build/sby.log" 2>&1 || true

status=0
for task in "${tasks[@]}"; do
  if [ "$(cat "$build/cd_swap_$task/status" 2>/dev/null | cut -d' ' -f1)" = "PASS" ]; then
    echo "formal cd_swap $task: PASS"
  else
    tail -20 "$build/cd_swap_$task/logfile.txt" 2>/dev/null || tail -20 "$build/sby.log"
    echo "formal cd_swap $task: FAIL"
    status=1
  fi
done
exit $status
