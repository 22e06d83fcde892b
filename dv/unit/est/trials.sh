#!/usr/bin/env bash
# ============================================================================
# trials.sh
# Runs the 200 seeded accuracy trials in each build
# ============================================================================
set -euo pipefail

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: trials.sh BUILD_DIR [small|large|both]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
which=${2:-both}
jobs=${JOBS:-2}
sims=${TRIAL_SIMS:-4}
trials=200

# Build parameters and the seed of each build's trial set
declare -A params=(
  [small]="-GNUM_CHANNELS=2 -GFFT_POINTS=256 -GDISP_MAX=12000"
  [large]="-GNUM_CHANNELS=4 -GFFT_POINTS=1024 -GDISP_MAX=50000"
)
declare -A points=([small]=256 [large]=1024)
declare -A disp_max=([small]=12000 [large]=50000)
declare -A seed=([small]=2001 [large]=5001)

run_build() {
  local name=$1
  local obj="$build/$name/obj"
  local parts=$sims
  if [ "$parts" -lt 1 ] || [ "$parts" -gt $trials ]; then
    echo "trials.sh: $parts simulators for $trials trials" >&2
    return 1
  fi
  rm -rf "$build/$name"/part_*
  mkdir -p "$build/$name"

  # A large-build sweep takes about 20 s of simulation, so the model is
  # compiled for speed rather than for a short build
  # shellcheck disable=SC2086
  if ! (cd "$root" && verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -O3 \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
    ${params[$name]} --top-module tb_est -Mdir "$obj" -o tb_est \
    -f rtl/est.f rtl/chk/bmj_est_chk.sv dv/unit/est/tb_est.sv) > "$build/$name/build.log" 2>&1; then
    tail -40 "$build/$name/build.log"
    echo "trials est $name: FAIL (build)"
    return 1
  fi

  # One trial set per build, its corners first, split into one part per
  # simulator. Every trial has a seed of its own, so the set does not depend
  # on the number of parts.
  local pids=()
  local dirs=()
  local part
  for ((part = 0; part < parts; part++)); do
    local dir="$build/$name/part_$part"
    mkdir -p "$dir"
    if ! python3 "$here/est_test.py" gen --dir "$dir" --points "${points[$name]}" \
      --disp-max "${disp_max[$name]}" --seed "${seed[$name]}" --trials $trials --corners \
      --part $part --parts "$parts"; then
      echo "trials est $name: FAIL (vectors)"
      return 1
    fi
    dirs+=(--dir "$dir")
  done
  for ((part = 0; part < parts; part++)); do
    local dir="$build/$name/part_$part"
    local count=$(((part + 1) * trials / parts - part * trials / parts))
    "$obj/tb_est" +dir="$dir" +mode=trials +cases="$count" +no_coef > "$dir/sim.log" 2>&1 &
    pids+=($!)
  done

  local status=0
  for ((part = 0; part < parts; part++)); do
    wait "${pids[$part]}" || status=1
    if ! grep -q "^tb_est: PASS" "$build/$name/part_$part/sim.log"; then
      tail -20 "$build/$name/part_$part/sim.log"
      status=1
    fi
  done

  echo "trials est $name:"
  if ! python3 "$here/est_test.py" check "${dirs[@]}" --trial-set $trials --min-hit-rate 0.95; then
    status=1
  fi
  if [ $status -ne 0 ]; then
    echo "trials est $name: FAIL"
    return 1
  fi
  echo "trials est $name: PASS"
}

status=0
case $which in
  small) run_build small || status=1 ;;
  large) run_build large || status=1 ;;
  both)
    run_build small || status=1
    run_build large || status=1
    ;;
  *)
    echo "trials.sh: unknown build $which" >&2
    exit 2
    ;;
esac
if [ $status -ne 0 ]; then
  echo "trials est: FAIL"
  exit 1
fi
echo "trials est: PASS"
