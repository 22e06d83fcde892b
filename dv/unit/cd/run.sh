#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the dispersion unit testbench, both builds
# ============================================================================
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: run.sh BUILD_DIR" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${JOBS:-1}

# Coverage options when BMJ_COVERAGE is set
source "$root/dv/coverage/hooks.sh"

build_one() {
  local points=$1 disp_max=$2 seed=$3
  local dir="$build/n$points"
  mkdir -p "$dir"

  python3 "$here/cd_model.py" --points "$points" --disp-max "$disp_max" --out "$dir"

  (cd "$root" && verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" --top-module tb_cd -Mdir "$dir/obj" -o tb_cd \
    -GPOINTS="$points" -GDISP_MAX="$disp_max" -GSEED="$seed" \
    -f rtl/cd.f rtl/chk/bmj_cd_chk.sv dv/unit/cd/tb_cd.sv "${cov_opts[@]}") > "$dir/build.log" 2>&1
  cov_wrap "$dir/obj/tb_cd"
}

run_one() {
  local points=$1 disp_max=$2
  local dir="$build/n$points"

  # A failed check prints TB CHECK FAILED, which the mutant runner counts as a
  # kill. An exit on a signal is a crash and prints no such line.
  local sim_status=0
  "$dir/obj/tb_cd" +tables="$dir" +out="$dir" > "$dir/sim.log" 2>&1 || sim_status=$?
  cat "$dir/sim.log"
  if [ $sim_status -ge 128 ]; then
    echo "FAIL: simulation N=$points, exit status $sim_status"
    return 1
  fi
  grep -q "tb_cd N=$points: PASS" "$dir/sim.log" || { echo "TB CHECK FAILED: simulation N=$points"; return 1; }

  python3 "$here/cd_check.py" --points "$points" --disp-max "$disp_max" --dir "$dir" ||
    { echo "TB CHECK FAILED: N=$points against the model"; return 1; }
}

# The two builds compile side by side, one core each
build_one 256 12000 11 &
small=$!
build_one 1024 50000 12 &
large=$!

status=0
if wait $small; then
  run_one 256 12000 || status=1
else
  tail -40 "$build/n256/build.log"
  echo "FAIL: build N=256"
  status=1
fi
if wait $large; then
  run_one 1024 50000 || status=1
else
  tail -40 "$build/n1024/build.log"
  echo "FAIL: build N=1024"
  status=1
fi

if [ $status -ne 0 ]; then
  echo "unit cd: FAIL"
  exit 1
fi
echo "unit cd: PASS"
