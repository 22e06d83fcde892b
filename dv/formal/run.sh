#!/usr/bin/env bash
# ============================================================================
# run.sh
# Runs every formal harness and summarizes each proof
# ============================================================================
set -uo pipefail

if [ $# -ne 1 ]; then
  echo "usage: run.sh BUILD_DIR" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
limit=${FORMAL_TIMEOUT:-900}
jobs=${FORMAL_JOBS:-2}
export TMPDIR=/tmp

# Value of KEY in the [options] or [engines] section of a task's config
option() {
  awk -v key="$2" '
    /^\[/ { section = $0; next }
    section == "[options]" && $1 == key { print $2; exit }
  ' "$1"
}

engine() {
  awk '/^\[/ { section = $0; next } section == "[engines]" && NF { print; exit }' "$1"
}

# Kind of a task that passed, from its mode, depth and engine
kind() {
  local config=$1 mode depth eng
  mode=$(option "$config" mode)
  depth=$(option "$config" depth)
  eng=$(engine "$config")
  case "$mode" in
    prove)
      case "$eng" in
        abc\ pdr*) echo "unbounded (PDR)" ;;
        smtbmc*) echo "unbounded (k-induction, k = ${depth:-20})" ;;
        *) echo "unbounded ($eng)" ;;
      esac
      ;;
    bmc) echo "bounded, depth ${depth:-20}" ;;
    cover) echo "cover, depth ${depth:-20}" ;;
    *) echo "unknown mode '$mode'" ;;
  esac
}

seconds() {
  sed -n 's/.*summary: Elapsed clock time .*(\([0-9]*\)).*/\1/p' "$1" | tail -1
}

status=0
total=0
tasks_run=0
tasks_passed=0
for folder in "$here"/*/; do
  harness=$(basename "$folder")
  sby_files=("$folder"*.sby)
  out="$build/$harness"
  rm -rf "$out"
  mkdir -p "$out"

  if [ ${#sby_files[@]} -ne 1 ] || [ ! -f "${sby_files[0]}" ]; then
    printf 'FAIL  %-10s %s\n' "$harness" "not exactly one .sby file"
    status=1
    continue
  fi
  sby_file=${sby_files[0]}

  if ! tasks=$(cd "$folder" && sby --dumptasks "$(basename "$sby_file")" 2> "$out/tasks.log") ||
    [ -z "$tasks" ]; then
    printf 'FAIL  %-10s %s\n' "$harness" "no task list in $(basename "$sby_file")"
    status=1
    continue
  fi

  # All tasks of a harness in one call, because they share one status database
  # under the prefix, and a second call with -f would delete it
  # shellcheck disable=SC2086
  (cd "$folder" &&
    timeout "$limit" sby -f -j "$jobs" --prefix "$out/$harness" "$(basename "$sby_file")" $tasks) \
    > "$out/sby.log" 2>&1
  rc=$?

  # Every task of the .sby must have run and passed
  harness_failed=0
  for task in $tasks; do
    tasks_run=$((tasks_run + 1))
    dir="$out/${harness}_$task"
    if [ ! -f "$dir/status" ]; then
      printf 'FAIL  %-10s %-10s %-38s\n' "$harness" "$task" "did not finish (sby exit $rc)"
      harness_failed=1
      continue
    fi
    result=$(awk '{ print $1 }' "$dir/status")
    time=$(seconds "$dir/logfile.txt")
    total=$((total + ${time:-0}))
    if [ "$result" = "PASS" ]; then
      tasks_passed=$((tasks_passed + 1))
      printf 'PASS  %-10s %-10s %-38s %4s s\n' "$harness" "$task" "$(kind "$dir/config.sby")" "${time:-?}"
    else
      printf 'FAIL  %-10s %-10s %-38s %4s s\n' "$harness" "$task" "status $result" "${time:-?}"
      tail -20 "$dir/logfile.txt"
      harness_failed=1
    fi
  done

  if [ $rc -ne 0 ] && [ $harness_failed -eq 0 ]; then
    printf 'FAIL  %-10s %s\n' "$harness" "sby exit $rc"
    harness_failed=1
  fi
  if [ $harness_failed -ne 0 ]; then
    tail -20 "$out/sby.log"
    status=1
  fi
done

if [ $tasks_run -eq 0 ]; then
  echo "formal: no task found"
  status=1
fi

echo "formal: ${tasks_passed} of ${tasks_run} tasks passed"
echo "formal: sum of task times ${total} s"
if [ $status -ne 0 ]; then
  echo "formal: FAIL"
else
  echo "formal: PASS"
fi
exit $status
