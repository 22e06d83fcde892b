#!/usr/bin/env bash
# ============================================================================
# check.sh
# Run one check and record its result
# ============================================================================
# Usage: dv/check.sh RESULTS_FILE NAME COMMAND...
# The check passes only when the command exits 0. Its output goes to
# build/logs/NAME.log, and a PASS or FAIL line goes to RESULTS_FILE.
set -u
results=$1
name=$2
shift 2
mkdir -p "$(dirname "$results")" build/logs
log=build/logs/${name}.log
start=$(date +%s)
if "$@" >"$log" 2>&1; then
  status=PASS
else
  status=FAIL
fi
secs=$(( $(date +%s) - start ))
echo "$status $name ${secs}s" | tee -a "$results"
if [ "$status" = FAIL ]; then
  tail -n 25 "$log" | sed 's/^/    /'
  exit 1
fi
