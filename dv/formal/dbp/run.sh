#!/usr/bin/env bash
# ============================================================================
# run.sh
# Runs the disabled backpropagation exact-delay proof and cover
# ============================================================================
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: run.sh BUILD_DIR" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)

cd "$here"
status=0
for task in prove cover; do
  if TMPDIR=/tmp sby -f --prefix "$build/dbp" dbp.sby "$task" > "$build/$task.log" 2>&1; then
    echo "formal dbp $task: PASS"
  else
    tail -20 "$build/$task.log"
    echo "formal dbp $task: FAIL"
    status=1
  fi
done
exit $status
