#!/usr/bin/env bash
# ============================================================================
# trials.sh
# Runs the 200 seeded accuracy trials, small build
# ============================================================================
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: trials.sh BUILD_DIR" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${JOBS:-2}
obj="$build/trials_obj"

if ! (cd "$root" && verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
  -fno-inline --unroll-count 4 --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -GNUM_CHANNELS=2 -GFFT_POINTS=256 -GDISP_MAX=12000 --top-module tb_est -Mdir "$obj" -o tb_est \
  -f rtl/est.f rtl/chk/bmj_est_chk.sv dv/unit/est/tb_est.sv) > "$build/trials_build.log" 2>&1; then
  tail -40 "$build/trials_build.log"
  echo "trials est: FAIL (build)"
  exit 1
fi

# Two halves of 100 trials from fixed seeds, one simulator each
pids=()
dirs=()
for half in 1 2; do
  dir="$build/trials_$half"
  mkdir -p "$dir"
  python3 "$here/est_test.py" gen --dir "$dir" --points 256 --disp-max 12000 --seed $((2000 + half)) \
    --trials 100
  "$obj/tb_est" +dir="$dir" +mode=trials +cases=100 > "$dir/sim.log" 2>&1 &
  pids+=($!)
  dirs+=(--dir "$dir")
done

status=0
for index in 0 1; do
  wait "${pids[$index]}" || status=1
  if ! grep -q "^tb_est: PASS" "$build/trials_$((index + 1))/sim.log"; then
    tail -20 "$build/trials_$((index + 1))/sim.log"
    status=1
  fi
done

if ! python3 "$here/est_test.py" check "${dirs[@]}" --expect 100 --min-hit-rate 0.95; then
  status=1
fi
if [ $status -ne 0 ]; then
  echo "trials est: FAIL"
  exit 1
fi
echo "trials est: PASS"
