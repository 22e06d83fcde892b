#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the equalizer unit test
# ============================================================================
set -euo pipefail

build=${1:?usage: run.sh BUILD_FOLDER [reduced]}
set_name=${2:-unit}
root=$(cd "$(dirname "$0")/../../.." && pwd)
here="$root/dv/unit/mimo"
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

# ----------------------------------------------------------------------------
# Builds, the gradient delay testbench beside the unit
# ----------------------------------------------------------------------------
checkers=(rtl/chk/bmj_mimo_chk.sv rtl/chk/bmj_mimo_grad_delay_chk.sv rtl/chk/bmj_ram_chk.sv)

# Scenarios as name:gradient symbols
scenarios=$(python3 "$here/mimo_test.py" list --set "$set_name")
[ -n "$scenarios" ] || {
  echo "mimo: no scenarios in set $set_name"
  exit 1
}

# The gradient delay is built at the package's gradient symbols and at one
build_delay() {
  local width
  for width in "" 1; do
    verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
      -f rtl/mimo.f "${checkers[@]}" "$here/tb_mimo_grad_delay.sv" --top-module tb_mimo_grad_delay \
      ${width:+-GUPDATE_SYMBOLS=$width} "${cov_opts[@]}" --Mdir "$build/delay${width}_obj" \
      -o tb_mimo_grad_delay > "$build/delay${width}_build.log" 2>&1 || return 1
  done
}
delay_build=
if [ "$set_name" = unit ]; then
  build_delay &
  delay_build=$!
fi

# Unit build folder of a gradient width, obj at the package's own
obj_dir() {
  if [ "$1" = 4 ]; then
    echo "$build/obj"
  else
    echo "$build/obj_grad$1"
  fi
}

# One unit build for each gradient width that a scenario uses
widths=$(tr ' ' '\n' <<< "$scenarios" | cut -d: -f2 | sort -ru)
for width in $widths; do
  obj=$(obj_dir "$width")
  verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    -f rtl/mimo.f "${checkers[@]}" "$here/tb_mimo.sv" --top-module tb_mimo "${cov_opts[@]}" \
    -GUPDATE_SYMBOLS="$width" --Mdir "$obj" -o tb_mimo > "$obj.build.log" 2>&1 || {
    tail -40 "$obj.build.log"
    echo "mimo: build at $width gradient symbols FAILED"
    [ -n "$delay_build" ] && stop_job "$delay_build"
    exit 1
  }
  cov_wrap "$obj/tb_mimo"
done

# ----------------------------------------------------------------------------
# Scenarios, two at a time
# ----------------------------------------------------------------------------
# A failed check prints TB CHECK FAILED, which the mutant runner counts as a
# kill. A simulator exit on a signal is a crash and prints no such line.
run_scenario() {
  local name=$1 width=$2 status=0
  rm -f "$build/$name".*
  python3 "$here/mimo_test.py" gen --scenario "$name" --dir "$build" || return 1
  "$(obj_dir "$width")/tb_mimo" +stim="$build/$name.stim" +out="$build/$name.out" \
    +taps="$build/$name.taps" > "$build/$name.sim.log" 2>&1 || status=$?
  if [ $status -ne 0 ]; then
    [ $status -lt 128 ] && echo "TB CHECK FAILED: $name simulation exit status $status"
    return 1
  fi
  python3 "$here/mimo_test.py" check --scenario "$name" --dir "$build" > "$build/$name.check.log" 2>&1
}

# Prints the results of a finished scenario and fails where it failed
report_scenario() {
  local name=$1
  grep -h "tb_mimo\|Error\|error\|Assert" "$build/$name.sim.log" 2> /dev/null | head -5 || true
  if [ ! -f "$build/$name.check.log" ]; then
    echo "$name: FAIL no check results"
    return 1
  fi
  cat "$build/$name.check.log"
  if grep -q ": FAIL" "$build/$name.check.log"; then
    echo "TB CHECK FAILED: $name against the model"
    return 1
  fi
  grep -q ": PASS$" "$build/$name.check.log"
}

# The first failed scenario ends the run, and the scenarios still running are
# stopped, so a mutant costs only the time to its first failure
status=0
declare -A running=()
queue=($scenarios)
while [ ${#queue[@]} -gt 0 ] || [ ${#running[@]} -gt 0 ]; do
  while [ ${#running[@]} -lt 2 ] && [ ${#queue[@]} -gt 0 ]; do
    run_scenario "${queue[0]%%:*}" "${queue[0]##*:}" &
    running[$!]=${queue[0]%%:*}
    queue=("${queue[@]:1}")
  done
  finished=
  result=0
  wait -n -p finished "${!running[@]}" || result=$?
  if [ -z "$finished" ]; then
    echo "mimo: lost track of the scenario jobs"
    status=1
    break
  fi
  name=${running[$finished]}
  unset "running[$finished]"
  if ! report_scenario "$name"; then
    status=1
  elif [ $result -ne 0 ]; then
    echo "$name: FAIL exit status $result"
    status=1
  fi
  [ $status -eq 0 ] || break
done

if [ $status -ne 0 ]; then
  for pid in "${!running[@]}" $delay_build; do
    stop_job "$pid"
    wait "$pid" 2> /dev/null || true
  done
  [ ${#running[@]} -gt 0 ] && echo "mimo: stopped ${running[*]} after the first failure"
  echo "mimo: FAILED"
  exit 1
fi

if [ "$set_name" != unit ]; then
  echo "mimo: PASSED"
  exit 0
fi

# ----------------------------------------------------------------------------
# Gradient delay against its shift-register model
# ----------------------------------------------------------------------------
if wait "$delay_build"; then
  for width in "" 1; do
    log=$build/grad_delay${width}.sim.log
    cov_wrap "$build/delay${width}_obj/tb_mimo_grad_delay"
    delay_status=0
    "$build/delay${width}_obj/tb_mimo_grad_delay" > "$log" 2>&1 || delay_status=$?
    grep -h "tb_mimo_grad_delay\|Error\|Assert" "$log" | head -12 || true
    if [ $delay_status -ge 128 ]; then
      echo "grad_delay${width}: exit status $delay_status"
      status=1
    elif ! grep -q "^tb_mimo_grad_delay: PASS$" "$log"; then
      echo "TB CHECK FAILED: grad_delay${width}"
      status=1
    fi
  done
else
  tail -40 "$build/delay_build.log" "$build/delay1_build.log" 2>/dev/null
  echo "grad_delay: build FAILED"
  status=1
fi

# ----------------------------------------------------------------------------
# Reduced width
# ----------------------------------------------------------------------------
# Four symbols per clock is one filter slice beside the whole control path,
# with every gradient symbol and with one
for width in 4 1; do
  if verilator --lint-only -Wall -Wno-fatal --top-module bmj_mimo -GSYMBOLS=4 \
    -GUPDATE_SYMBOLS=$width -f rtl/mimo.f "${checkers[@]}" rtl/lint_waivers.vlt \
    > "$build/reduced${width}_lint.log" 2>&1 &&
    ! grep -q "^%Warning\|^%Error" "$build/reduced${width}_lint.log"; then
    echo "mimo: reduced width of 4 symbols and $width gradient symbols elaborates"
  else
    grep "^%Warning\|^%Error" "$build/reduced${width}_lint.log" | head -10
    echo "mimo: reduced width of 4 symbols and $width gradient symbols FAILED"
    status=1
  fi
done

if [ $status -ne 0 ]; then
  echo "mimo: FAILED"
  exit 1
fi
echo "mimo: PASSED"
