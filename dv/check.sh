#!/usr/bin/env bash
# ============================================================================
# check.sh
# Run one check and record its result
# ============================================================================
# Usage: dv/check.sh RESULTS_FILE NAME COMMAND...
# The check passes only when the command exits 0. Its output goes to
# build/logs/NAME.log, and a line with PASS or FAIL, the wall time and the
# processor time of the command goes to RESULTS_FILE.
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

# User and system time of the finished children, from the second line of
# times, which must run in this shell and not in a subshell
times > "$log.times"
cpu=$(awk 'NR == 2 {
  total = 0
  for (field = 1; field <= 2; field++) {
    split($field, part, "m")
    total += part[1] * 60 + part[2]
  }
  printf "%d", total
}' "$log.times")
rm -f "$log.times"
echo "$status $name ${secs}s cpu ${cpu}s" | tee -a "$results"
if [ "$status" = FAIL ]; then
  tail -n 25 "$log" | sed 's/^/    /'
  exit 1
fi
