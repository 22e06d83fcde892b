#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the estimator unit testbench
# ============================================================================
set -euo pipefail

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: run.sh BUILD_DIR [large]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${JOBS:-2}

# The large build runs the five accuracy corners one after another on one
# channel, compiled for speed. Its sweep takes about 20 s of simulation, and
# the scheduler sequence of the small build is written for two channels.
if [ "${2:-}" = "large" ]; then
  dir="$build/large"
  mkdir -p "$dir"
  python3 "$here/est_test.py" gen --dir "$dir" --points 1024 --disp-max 50000 --seed 11 --with-model
  if ! (cd "$root" && verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -O3 \
    -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
    -GNUM_CHANNELS=4 -GFFT_POINTS=1024 -GDISP_MAX=50000 --top-module tb_est -Mdir "$dir/obj" -o tb_est \
    -f rtl/est.f rtl/chk/bmj_est_chk.sv dv/unit/est/tb_est.sv) > "$dir/build.log" 2>&1; then
    tail -40 "$dir/build.log"
    echo "unit est large: FAIL (build)"
    exit 1
  fi
  "$dir/obj/tb_est" +dir="$dir" +mode=trials +cases=5 > "$dir/sim.log" 2>&1 || true
  grep "^tb_est" "$dir/sim.log"
  if ! grep -q "^tb_est: PASS" "$dir/sim.log"; then
    tail -20 "$dir/sim.log"
    echo "unit est large: FAIL (simulation)"
    exit 1
  fi
  if ! python3 "$here/est_test.py" check --dir "$dir" --expect 5 --with-model --coefficients; then
    echo "unit est large: FAIL (check)"
    exit 1
  fi
  echo "unit est large: PASS"
  exit 0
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
"$dir/obj/tb_est" +dir="$dir" +mode=unit +cases=8 > "$dir/sim.log" 2>&1 || true
grep "^tb_est" "$dir/sim.log"
if ! grep -q "^tb_est: PASS" "$dir/sim.log"; then
  tail -20 "$dir/sim.log"
  echo "unit est: FAIL (simulation)"
  exit 1
fi

if ! python3 "$here/est_test.py" check --dir "$dir" --expect 11 --with-model --coefficients; then
  echo "unit est: FAIL (check)"
  exit 1
fi
echo "unit est: PASS"
