#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the equalizer unit test
# ============================================================================
set -euo pipefail

build=${1:?usage: run.sh BUILD_FOLDER}
root=$(cd "$(dirname "$0")/../../.." && pwd)
here="$root/dv/unit/mimo"
mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root"

# Coverage options when BMJ_COVERAGE is set
source "$root/dv/coverage/hooks.sh"

# ----------------------------------------------------------------------------
# Builds, the gradient delay testbench beside the unit
# ----------------------------------------------------------------------------
checkers=(rtl/chk/bmj_mimo_chk.sv rtl/chk/bmj_mimo_grad_delay_chk.sv rtl/chk/bmj_ram_chk.sv)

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
build_delay &
delay_build=$!

verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -f rtl/mimo.f "${checkers[@]}" "$here/tb_mimo.sv" --top-module tb_mimo "${cov_opts[@]}" \
  --Mdir "$build/obj" -o tb_mimo > "$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  echo "mimo: build FAILED"
  exit 1
}
cov_wrap "$build/obj/tb_mimo"

# ----------------------------------------------------------------------------
# Scenarios, two at a time
# ----------------------------------------------------------------------------
# A failed check prints TB CHECK FAILED, which the mutant runner counts as a
# kill. A simulator exit on a signal is a crash and prints no such line.
run_scenario() {
  local name=$1 status=0
  rm -f "$build/$name".*
  python3 "$here/mimo_test.py" gen --scenario "$name" --dir "$build" || return 1
  "$build/obj/tb_mimo" +stim="$build/$name.stim" +out="$build/$name.out" \
    +taps="$build/$name.taps" > "$build/$name.sim.log" 2>&1 || status=$?
  if [ $status -ne 0 ]; then
    [ $status -lt 128 ] && echo "TB CHECK FAILED: $name simulation exit status $status"
    return 1
  fi
  python3 "$here/mimo_test.py" check --scenario "$name" --dir "$build" > "$build/$name.check.log" 2>&1
}

scenarios=$(python3 "$here/mimo_test.py" list)
status=0
pids=()
names=()
for name in $scenarios; do
  run_scenario "$name" &
  pids+=($!)
  names+=("$name")
  if [ ${#pids[@]} -ge 2 ]; then
    wait "${pids[0]}" || status=1
    pids=("${pids[@]:1}")
  fi
done
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done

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

for name in "${names[@]}"; do
  grep -h "tb_mimo\|Error\|error\|Assert" "$build/$name.sim.log" 2>/dev/null | head -5 || true
  if [ -f "$build/$name.check.log" ]; then
    cat "$build/$name.check.log"
  else
    echo "$name: FAIL no check results"
    status=1
  fi
  grep -q ": PASS$" "$build/$name.check.log" 2>/dev/null || status=1
  if grep -q ": FAIL" "$build/$name.check.log" 2>/dev/null; then
    echo "TB CHECK FAILED: $name against the model"
  fi
done

if [ $status -ne 0 ]; then
  echo "mimo: FAILED"
  exit 1
fi
echo "mimo: PASSED"
