#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the ADC interface, timing detector and Farrow tests
# ============================================================================
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: run.sh BUILD_DIR" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${JOBS:-2}

# Keep bytecode out of the source tree
export PYTHONDONTWRITEBYTECODE=1

# Coverage options when BMJ_COVERAGE is set
source "$root/dv/coverage/hooks.sh"

# build NAME TOP CHECKER [verilator options]
build_tb() {
  local name=$1 top=$2 checker=$3
  shift 3
  mkdir -p "$build/$name"
  (cd "$root" && verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    -O2 --top-module "$top" -Mdir "$build/$name/obj" -o "$top" "$@" "${cov_opts[@]}" \
    -f rtl/front.f "rtl/chk/$checker" "dv/unit/front/$top.sv") > "$build/$name/build.log" 2>&1 \
    || { tail -40 "$build/$name/build.log"; echo "FAIL: build $name"; return 1; }
  cov_wrap "$build/$name/obj/$top"
}

# The simulator exits non-zero on a failed assertion or $fatal
run_farrow() {
  local dir="$build/farrow"
  build_tb farrow tb_farrow bmj_farrow_chk.sv || return 1
  python3 "$here/farrow_test.py" gen "$dir"
  "$dir/obj/tb_farrow" +dir="$dir" > "$dir/sim.log" 2>&1 || { tail -20 "$dir/sim.log"; return 1; }
  python3 "$here/farrow_test.py" check "$dir"
}

run_adc() {
  local dir="$build/adc"
  build_tb adc tb_adc_if bmj_adc_if_chk.sv || return 1
  python3 "$here/adc_test.py" gen "$dir"
  "$dir/obj/tb_adc_if" +dir="$dir" > "$dir/sim.log" 2>&1 || { tail -20 "$dir/sim.log"; return 1; }
  python3 "$here/adc_test.py" check "$dir"
}

run_ted() {
  local points=$1
  local dir="$build/ted$points"
  build_tb "ted$points" tb_ted bmj_ted_chk.sv -GPOINTS="$points" || return 1
  python3 "$here/ted_test.py" gen "$dir" "$points"
  "$dir/obj/tb_ted" +dir="$dir" +mode=open > "$dir/sim_open.log" 2>&1 \
    || { tail -20 "$dir/sim_open.log"; return 1; }
  # shellcheck disable=SC2046
  "$dir/obj/tb_ted" +dir="$dir" +mode=closed $(cat "$dir/ted_closed_args.txt") \
    > "$dir/sim_closed.log" 2>&1 || { tail -20 "$dir/sim_closed.log"; return 1; }
  python3 "$here/ted_test.py" check "$dir" "$points"
}

run_adc_reset() {
  local dir="$build/adc_reset"
  build_tb adc_reset tb_adc_if bmj_adc_if_chk.sv || return 1
  python3 "$here/adc_test.py" gen-reset "$dir"
  "$dir/obj/tb_adc_if" +dir="$dir" > "$dir/sim.log" 2>&1 || { tail -20 "$dir/sim.log"; return 1; }
  python3 "$here/adc_test.py" check-reset "$dir"
}

# ----------------------------------------------------------------------------
# Parts
# ----------------------------------------------------------------------------
# FRONT_PARTS selects parts by name, all of them by default
parts=${FRONT_PARTS:-farrow adc adc_reset ted}
for part in $parts; do
  case $part in
    farrow | adc | adc_reset | ted) ;;
    *)
      echo "FAIL: unknown part $part (farrow, adc, adc_reset, ted)"
      exit 1
      ;;
  esac
done
if [ -z "${parts// /}" ]; then
  echo "FAIL: no part selected"
  exit 1
fi

status=0
for part in $parts; do
  case $part in
    farrow) run_farrow || { echo "FAIL: farrow"; status=1; } ;;
    adc) run_adc || { echo "FAIL: adc_if"; status=1; } ;;
    adc_reset) run_adc_reset || { echo "FAIL: adc_if reset"; status=1; } ;;
    ted)
      run_ted 1024 || { echo "FAIL: ted N=1024"; status=1; }
      run_ted 256 || { echo "FAIL: ted N=256"; status=1; }
      ;;
  esac
done

if [ $status -ne 0 ]; then
  echo "unit front: FAIL"
  exit 1
fi
echo "unit front: PASS ($parts)"
