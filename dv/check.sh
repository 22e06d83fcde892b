#!/usr/bin/env bash
# ============================================================================
# check.sh
# Run one check and record its result
# ============================================================================
# Usage: dv/check.sh RESULTS_FILE NAME COMMAND...
# The check passes only when the command exits 0. Its output goes to
# build/logs/NAME.log, and a line with PASS or FAIL, the wall time and the
# processor time of the command goes to RESULTS_FILE.
#
# BMJ_CHECK_DIRS may name the folders that the check builds into. After the
# command, Verilator's objects, archives, generated C++ and precompiled
# headers are deleted from them, which keeps executables, coverage data and
# logs for the checks after it. When the check fails and its log or a log in
# those folders reports a full disk, the result line ends in "disk-full".
#
# BMJ_CHECK_RECORD may name a file for the mutant runner, in which a unit
# check records its command, its result and a digest of the tree before and
# after it (dv/mutants/clean_record.py).
set -u
results=$1
name=$2
shift 2
mkdir -p "$(dirname "$results")" build/logs
log=build/logs/${name}.log
record=${BMJ_CHECK_RECORD:-}
if [ -n "$record" ]; then
  rm -f "$record"
  python3 dv/mutants/clean_record.py start "$record" "$name" "$@" ||
    echo "check.sh: no record of $name written to $record" >&2
fi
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

# The record is finished after the times are read, so its digest is not
# counted in the check's processor time
if [ -n "$record" ] && [ -f "$record" ]; then
  python3 dv/mutants/clean_record.py finish "$record" "$status" ||
    echo "check.sh: record $record of $name not finished" >&2
fi

# ----------------------------------------------------------------------------
# Full disk and build intermediates
# ----------------------------------------------------------------------------
dirs=()
read -r -a dirs <<< "${BMJ_CHECK_DIRS:-}"
note=
if [ "$status" = FAIL ]; then
  full_disk="No space left on device"
  if grep -q "$full_disk" "$log" 2>/dev/null; then
    note=" disk-full"
  elif [ ${#dirs[@]} -gt 0 ] &&
    find "${dirs[@]}" -name '*.log' -type f -exec grep -l "$full_disk" {} + 2>/dev/null | grep -q .; then
    note=" disk-full"
  fi
fi

# Verilator object folders are the ones that hold a *__ver.d file
for dir in "${dirs[@]}"; do
  [ -d "$dir" ] || continue
  find "$dir" -type f -name '*__ver.d' -printf '%h\n' | sort -u | while read -r objects; do
    find "$objects" -maxdepth 1 -type f \( -name '*.o' -o -name '*.a' -o -name '*.gch' \
      -o -name '*.cpp' -o -name '*.h' -o -name '*.d' \) -delete
  done
done

# ----------------------------------------------------------------------------
# Result
# ----------------------------------------------------------------------------
echo "$status $name ${secs}s cpu ${cpu}s$note" | tee -a "$results"
if [ "$status" = FAIL ]; then
  tail -n 25 "$log" | sed 's/^/    /'
  exit 1
fi
