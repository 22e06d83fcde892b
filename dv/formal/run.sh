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
for script in "$here"/*/run.sh; do
  harness=$(basename "$(dirname "$script")")
  sby_file=$(ls "$(dirname "$script")"/*.sby 2>/dev/null | head -1)
  out="$build/$harness"
  rm -rf "$out"
  mkdir -p "$out"

  if [ -z "$sby_file" ]; then
    printf 'FAIL  %-10s %s\n' "$harness" "no .sby file"
    status=1
    continue
  fi

  timeout "$limit" bash "$script" "$out" > "$out/run.log" 2>&1
  rc=$?

  # Every task of the .sby must have run and passed
  tasks=$(awk '/^\[/ { section = $0; next } section == "[tasks]" && NF { print $1 }' "$sby_file")
  for task in $tasks; do
    dir=$(ls -d "$out"/*_"$task" 2>/dev/null | head -1)
    if [ -z "$dir" ] || [ ! -f "$dir/status" ]; then
      printf 'FAIL  %-10s %-10s %-38s\n' "$harness" "$task" "did not finish (run.sh exit $rc)"
      status=1
      continue
    fi
    result=$(awk '{ print $1 }' "$dir/status")
    time=$(seconds "$dir/logfile.txt")
    total=$((total + ${time:-0}))
    if [ "$result" = "PASS" ]; then
      printf 'PASS  %-10s %-10s %-38s %4s s\n' "$harness" "$task" "$(kind "$dir/config.sby")" "${time:-?}"
    else
      printf 'FAIL  %-10s %-10s %-38s %4s s\n' "$harness" "$task" "status $result" "${time:-?}"
      status=1
    fi
  done

  if [ $rc -ne 0 ] && [ $status -eq 0 ]; then
    printf 'FAIL  %-10s %s\n' "$harness" "run.sh exit $rc"
    status=1
  fi
done

echo "formal: sum of task times ${total} s"
if [ $status -ne 0 ]; then
  echo "formal: FAIL"
else
  echo "formal: PASS"
fi
exit $status
