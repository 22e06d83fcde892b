#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the estimator unit testbench
# ============================================================================
set -euo pipefail

if [ $# -lt 1 ] || [ $# -gt 3 ]; then
  echo "usage: run.sh BUILD_DIR [large | lanes LANES | level | meet | grant]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${JOBS:-2}

# Testbench TOP (dv/unit/est/TOP.sv) compiled for speed
build_speed() {
  local label=$1 dir=$2 top=$3
  shift 3
  local params=("$@")
  if ! (cd "$root" && verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -O3 \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
    "${params[@]}" --top-module "$top" -Mdir "$dir/obj" -o "$top" \
    -f rtl/est.f rtl/chk/bmj_est_chk.sv "dv/unit/est/$top.sv") > "$dir/build.log" 2>&1; then
    tail -40 "$dir/build.log"
    echo "$label: FAIL (build)"
    exit 1
  fi
}

# One run of the unit testbench in a mode, then the check of its results
run_mode() {
  local label=$1 bench=$2 out=$3 expect=$4
  shift 4
  "$bench" +dir="$out" "$@" > "$out/sim.log" 2>&1 || true
  grep "^tb_est" "$out/sim.log"
  if ! grep -q "^tb_est: PASS" "$out/sim.log"; then
    tail -20 "$out/sim.log"
    echo "unit est: FAIL (${label}simulation)"
    exit 1
  fi
  if ! python3 "$here/est_test.py" check --dir "$out" --expect "$expect" --with-model --coefficients; then
    echo "unit est: FAIL (${label}check)"
    exit 1
  fi
}

# Accuracy cases one after another on one channel, compiled for speed, with
# the model comparison and the coefficient check
run_speed() {
  local label=$1 dir=$2 cases=$3
  shift 3
  build_speed "$label" "$dir" tb_est "$@"
  "$dir/obj/tb_est" +dir="$dir" +mode=trials +cases="$cases" > "$dir/sim.log" 2>&1 || true
  grep "^tb_est" "$dir/sim.log"
  if ! grep -q "^tb_est: PASS" "$dir/sim.log"; then
    tail -20 "$dir/sim.log"
    echo "$label: FAIL (simulation)"
    exit 1
  fi
  if ! python3 "$here/est_test.py" check --dir "$dir" --expect "$cases" --with-model --coefficients; then
    echo "$label: FAIL (check)"
    exit 1
  fi
  echo "$label: PASS"
  exit 0
}

# The large build runs the five accuracy corners. Its sweep takes about 20 s
# of simulation, and the scheduler sequence of the small build is written
# for two channels.
if [ "${2:-}" = "large" ]; then
  dir="$build/large"
  mkdir -p "$dir"
  python3 "$here/est_test.py" gen --dir "$dir" --points 1024 --disp-max 50000 --seed 11 --with-model
  run_speed "unit est large" "$dir" 5 -GNUM_CHANNELS=4 -GFFT_POINTS=1024 -GDISP_MAX=50000
fi

# A reduced engine in the small build runs one case midway between coarse
# steps, whose fine pass is not clipped, so its sweep is the longest
if [ "${2:-}" = "lanes" ]; then
  lanes=${3:?usage: run.sh BUILD_DIR lanes LANES}
  dir="$build/lanes_$lanes"
  mkdir -p "$dir"
  python3 "$here/est_test.py" gen --dir "$dir" --points 256 --disp-max 12000 --seed 11 --with-model \
    --case 3 --lanes "$lanes"
  run_speed "unit est lanes $lanes" "$dir" 1 -GNUM_CHANNELS=2 -GFFT_POINTS=256 -GDISP_MAX=12000 \
    -GENGINE_LANES="$lanes"
fi

# Two snapshots at the nominal tap level and at 1/2 to 1/64 of it, a sweep
# each in the small build, against the model
if [ "${2:-}" = "level" ]; then
  dir="$build/level"
  rm -rf "$dir"
  mkdir -p "$dir"
  python3 "$here/est_level_test.py" gen --dir "$dir" --points 256 --disp-max 12000
  build_speed "unit est level" "$dir" tb_est -GNUM_CHANNELS=2 -GFFT_POINTS=256 -GDISP_MAX=12000
  cases=$(find "$dir" -maxdepth 1 -name 'case_*.hex' | wc -l)
  "$dir/obj/tb_est" +dir="$dir" +mode=trials +cases="$cases" +no_coef > "$dir/sim.log" 2>&1 || true
  grep "^tb_est" "$dir/sim.log"
  if ! grep -q "^tb_est: PASS" "$dir/sim.log"; then
    tail -20 "$dir/sim.log"
    echo "unit est level: FAIL (simulation)"
    exit 1
  fi
  if ! python3 "$here/est_level_test.py" check --dir "$dir"; then
    echo "unit est level: FAIL (check)"
    exit 1
  fi
  echo "unit est level: PASS"
  exit 0
fi
# Requests that meet in the small build: the first grant after rst_n, a
# SWEEP_START in the clock BUSY falls, and channel resets at and just before
# the result edge, over four sweeps
if [ "${2:-}" = "meet" ]; then
  dir="$build/meet"
  mkdir -p "$dir"
  build_speed "unit est meet" "$dir" tb_est_meet -GNUM_CHANNELS=2 -GFFT_POINTS=256 -GDISP_MAX=12000
  "$dir/obj/tb_est_meet" +seed=1 > "$dir/sim.log" 2>&1 || true
  grep "^tb_est_meet" "$dir/sim.log"
  if ! grep -q "^tb_est_meet: PASS" "$dir/sim.log"; then
    tail -20 "$dir/sim.log"
    echo "unit est meet: FAIL (simulation)"
    exit 1
  fi
  echo "unit est meet: PASS"
  exit 0
fi
# Grant order and wait with four channels at 256 points: all four request
# together three times, with a waiting channel, the granted channel and the
# next channel in order reset among them
if [ "${2:-}" = "grant" ]; then
  dir="$build/grant"
  mkdir -p "$dir"
  build_speed "unit est grant" "$dir" tb_est_grant -GNUM_CHANNELS=4 -GFFT_POINTS=256 -GDISP_MAX=12000
  "$dir/obj/tb_est_grant" +seed=1 > "$dir/sim.log" 2>&1 || true
  grep "^tb_est_grant" "$dir/sim.log"
  if ! grep -q "^tb_est_grant: PASS" "$dir/sim.log"; then
    tail -20 "$dir/sim.log"
    echo "unit est grant: FAIL (simulation)"
    exit 1
  fi
  echo "unit est grant: PASS"
  exit 0
fi
if [ $# -gt 1 ]; then
  echo "usage: run.sh BUILD_DIR [large | lanes LANES | level | meet | grant]" >&2
  exit 2
fi

dir="$build/small"
mkdir -p "$dir"

# Coverage options when BMJ_COVERAGE is set
source "$root/dv/coverage/hooks.sh"

# Directed accuracy cases and three saturation cases, with the model's
# expectations
python3 "$here/est_test.py" gen --dir "$dir" --points 256 --disp-max 12000 --seed 11 --with-model \
  --saturation

if ! (cd "$root" && verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
  -fno-inline --unroll-count 4 --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -GNUM_CHANNELS=2 -GFFT_POINTS=256 -GDISP_MAX=12000 --top-module tb_est -Mdir "$dir/obj" -o tb_est \
  -f rtl/est.f rtl/chk/bmj_est_chk.sv dv/unit/est/tb_est.sv "${cov_opts[@]}") > "$dir/build.log" 2>&1; then
  tail -40 "$dir/build.log"
  echo "unit est: FAIL (build)"
  exit 1
fi
cov_wrap "$dir/obj/tb_est"

# Five accuracy sweeps and three saturation sweeps, then the scheduler
# sequence: three more results and one aborted sweep
run_mode "" "$dir/obj/tb_est" "$dir" 11 +mode=unit +cases=8

# Global and channel resets in mid-capture and mid-sweep, each followed by a
# start in the first clock out of reset, from random initial state. Every
# sweep after a reset must repeat the result of its snapshot from power-up.
resets="$dir/resets"
rm -rf "$resets"
mkdir -p "$resets"
cp "$dir"/case_*.hex "$dir/cases.json" "$resets"
run_mode "resets, " "$dir/obj/tb_est" "$resets" 8 +mode=resets +cases=8 +verilator+seed+5 +verilator+rand+reset+2
echo "unit est: PASS"
