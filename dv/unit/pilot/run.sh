#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the pilot unit test
# ============================================================================
set -euo pipefail

build=${1:?usage: run.sh BUILD_FOLDER [unit|long]}
set_name=${2:-unit}
root=$(cd "$(dirname "$0")/../../.." && pwd)
here="$root/dv/unit/pilot"
jobs="${PILOT_JOBS:-2}"
mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root"

# Coverage options when BMJ_COVERAGE is set
source "$root/dv/coverage/hooks.sh"

# Ends a job and every process under it. Each one is stopped before its
# children are listed, so none starts another meanwhile.
stop_job() {
  local pid=$1 child
  kill -STOP "$pid" 2> /dev/null || return 0
  for child in $(pgrep -P "$pid"); do
    stop_job "$child"
  done
  kill -KILL "$pid" 2> /dev/null || true
}

scenarios=$(python3 "$here/pilot_test.py" list --set "$set_name")
[ -n "$scenarios" ] || {
  echo "pilot: no scenarios in set $set_name"
  exit 1
}

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
checkers=(rtl/chk/bmj_pilot_chk.sv rtl/chk/bmj_pilot_data_delay_chk.sv rtl/chk/bmj_pilot_scan_chk.sv)
verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
  -f rtl/pilot.f "${checkers[@]}" "$here/tb_pilot.sv" --top-module tb_pilot "${cov_opts[@]}" \
  --Mdir "$build/obj" -o tb_pilot > "$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  echo "pilot: build FAILED"
  exit 1
}
cov_wrap "$build/obj/tb_pilot"

# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
# Each scenario starts from a random initial state of its own seed. A failed
# check prints TB CHECK FAILED, which the mutant runner counts as a kill. A
# simulator exit on a signal is a crash and prints no such line.
run_scenario() {
  local name=$1 seed=$2 status=0
  rm -f "$build/$name".*
  python3 "$here/pilot_test.py" gen --scenario "$name" --dir "$build" \
    > "$build/$name.gen.log" 2>&1 || {
    cat "$build/$name.gen.log"
    return 2
  }
  "$build/obj/tb_pilot" +stim="$build/$name.stim" +exp="$build/$name.exp" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 > "$build/$name.sim.log" 2>&1 || status=$?
  if [ $status -ge 128 ]; then
    return 2
  fi
  if [ $status -ne 0 ] || ! grep -q "^tb_pilot: PASS$" "$build/$name.sim.log"; then
    echo "TB CHECK FAILED: $name" >> "$build/$name.sim.log"
    return 1
  fi
  # The vectors of a passed scenario are large and are not kept
  rm -f "$build/$name.stim" "$build/$name.exp"
}

report_scenario() {
  local name=$1 result=$2
  cat "$build/$name.gen.log" 2> /dev/null || true
  grep -h "MISMATCH\|Assertion\|Error\|%Fatal\|words compared\|TB CHECK FAILED" \
    "$build/$name.sim.log" 2> /dev/null || true
  case $result in
    0) echo "$name: PASS" ;;
    1) echo "$name: FAIL against the model" ;;
    *) echo "$name: FAIL no result (generator or simulator ended abnormally)" ;;
  esac
  [ "$result" -eq 0 ]
}

# The first failed scenario ends the run unless PILOT_KEEP_GOING is set, so
# a mutant costs only the time to its first failure
status=0
seed=1
declare -A running=()
queue=($scenarios)
while [ ${#queue[@]} -gt 0 ] || [ ${#running[@]} -gt 0 ]; do
  while [ ${#running[@]} -lt "$jobs" ] && [ ${#queue[@]} -gt 0 ]; do
    run_scenario "${queue[0]}" "$seed" &
    running[$!]=${queue[0]}
    queue=("${queue[@]:1}")
    seed=$((seed + 1))
  done
  finished=
  result=0
  wait -n -p finished "${!running[@]}" || result=$?
  if [ -z "$finished" ]; then
    echo "pilot: lost track of the scenario jobs"
    status=1
    break
  fi
  name=${running[$finished]}
  unset "running[$finished]"
  report_scenario "$name" "$result" || status=1
  if [ $status -ne 0 ] && [ -z "${PILOT_KEEP_GOING:-}" ]; then
    break
  fi
done

if [ $status -ne 0 ]; then
  for pid in "${!running[@]}"; do
    stop_job "$pid"
    wait "$pid" 2> /dev/null || true
  done
  [ ${#running[@]} -gt 0 ] && echo "pilot: stopped ${running[*]} after the first failure"
  echo "pilot: FAILED"
  exit 1
fi

# ----------------------------------------------------------------------------
# Cover points over the unit set
# ----------------------------------------------------------------------------
if [ "$set_name" != unit ]; then
  echo "pilot: PASSED"
  exit 0
fi
if ! python3 "$here/pilot_test.py" cover --set "$set_name" --dir "$build" \
  > "$build/cover.log" 2>&1; then
  cat "$build/cover.log"
  echo "pilot: cover points FAILED"
  exit 1
fi
echo "pilot: $(grep -c '^cover ' "$build/cover.log") cover bins, every one hit"
echo "pilot: PASSED"
