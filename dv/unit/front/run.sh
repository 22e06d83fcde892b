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

# sim LOG BINARY ARGS...
# The simulator exits with 1 on a failed assertion, $error or $fatal, and
# that prints TB CHECK FAILED, which the mutant runner counts as a kill. An
# exit on a signal is a crash and prints no such line.
sim() {
  local log=$1 status=0
  shift
  "$@" > "$log" 2>&1 || status=$?
  [ $status -eq 0 ] && return 0
  tail -20 "$log"
  if [ $status -lt 128 ]; then
    echo "TB CHECK FAILED: $(basename "$1") exit status $status"
  else
    echo "FAIL: $(basename "$1") exit status $status"
  fi
  return 1
}

# check SCRIPT ARGS...
# The Python checks exit with 1 on a mismatch against the model
check() {
  local status=0
  python3 "$@" || status=$?
  [ $status -eq 0 ] && return 0
  [ $status -eq 1 ] && echo "TB CHECK FAILED: $(basename "$1") $2"
  return 1
}

run_farrow() {
  local dir="$build/farrow"
  build_tb farrow tb_farrow bmj_farrow_chk.sv || return 1
  python3 "$here/farrow_test.py" gen "$dir"
  sim "$dir/sim.log" "$dir/obj/tb_farrow" +dir="$dir" || return 1
  check "$here/farrow_test.py" check "$dir"
}

run_adc() {
  local dir="$build/adc"
  build_tb adc tb_adc_if bmj_adc_if_chk.sv || return 1
  python3 "$here/adc_test.py" gen "$dir"
  sim "$dir/sim.log" "$dir/obj/tb_adc_if" +dir="$dir" || return 1
  check "$here/adc_test.py" check "$dir"
}

run_ted() {
  local points=$1
  local dir="$build/ted$points"
  build_tb "ted$points" tb_ted bmj_ted_chk.sv -GPOINTS="$points" || return 1
  python3 "$here/ted_test.py" gen "$dir" "$points"
  sim "$dir/sim_open.log" "$dir/obj/tb_ted" +dir="$dir" +mode=open || return 1
  # shellcheck disable=SC2046
  sim "$dir/sim_closed.log" "$dir/obj/tb_ted" +dir="$dir" +mode=closed \
    $(cat "$dir/ted_closed_args.txt") || return 1
  check "$here/ted_test.py" check "$dir" "$points"
}

# Open and closed loop at the nominal bin level and below it
run_ted_level() {
  local points=$1
  local dir="$build/ted_level$points"
  build_tb "ted_level$points" tb_ted bmj_ted_chk.sv -GPOINTS="$points" || return 1
  python3 "$here/ted_level_test.py" gen "$dir" "$points"
  for level in "$dir"/level_*; do
    sim "$level/sim_open.log" "$dir/obj/tb_ted" +dir="$level" +mode=open || return 1
    # shellcheck disable=SC2046
    sim "$level/sim_closed.log" "$dir/obj/tb_ted" +dir="$level" +mode=closed \
      $(cat "$level/ted_closed_args.txt") || return 1
  done
  check "$here/ted_level_test.py" check "$dir" "$points"
}

# Phases A and B again on further seeds, one build for every seed
run_adc_seeds() {
  local dir="$build/adc_seeds"
  build_tb adc_seeds tb_adc_if bmj_adc_if_chk.sv || return 1
  local seed status=0
  for seed in $adc_seeds; do
    mkdir -p "$dir/seed$seed"
    ADC_SEED=$seed python3 "$here/adc_test.py" gen "$dir/seed$seed"
    if ! sim "$dir/seed$seed/sim.log" "$dir/obj/tb_adc_if" +dir="$dir/seed$seed" ||
      ! ADC_SEED=$seed check "$here/adc_test.py" check "$dir/seed$seed"; then
      echo "FAIL: adc_if seed $seed"
      status=1
    fi
  done
  return $status
}

run_adc_reset() {
  local dir="$build/adc_reset"
  build_tb adc_reset tb_adc_if bmj_adc_if_chk.sv || return 1
  python3 "$here/adc_test.py" gen-reset "$dir"
  sim "$dir/sim.log" "$dir/obj/tb_adc_if" +dir="$dir" || return 1
  check "$here/adc_test.py" check-reset "$dir"
}

# Resets in traffic at a narrower word, where a deskew reaches past the reset
run_adc_reset_narrow() {
  local samples=$1
  local dir="$build/adc_reset$samples"
  build_tb "adc_reset$samples" tb_adc_if bmj_adc_if_chk.sv -GSAMPLES="$samples" || return 1
  python3 "$here/adc_test.py" gen-reset "$dir" "$samples"
  sim "$dir/sim.log" "$dir/obj/tb_adc_if" +dir="$dir" || return 1
  check "$here/adc_test.py" check-reset "$dir" "$samples"
}

# Resets of converged loops, alone, in traffic and with the clock stopped
run_adc_loop_reset() {
  local dir="$build/adc_loop_reset"
  build_tb adc_loop_reset tb_adc_if bmj_adc_if_chk.sv || return 1
  python3 "$here/adc_test.py" gen-loop-reset "$dir"
  sim "$dir/sim.log" "$dir/obj/tb_adc_if" +dir="$dir" || return 1
  check "$here/adc_test.py" check-loop-reset "$dir"
}

# Phase A again at a narrower word, with deskews that reach back past the
# word before
run_adc_narrow() {
  local samples=$1
  local dir="$build/adc$samples"
  build_tb "adc$samples" tb_adc_if bmj_adc_if_chk.sv -GSAMPLES="$samples" || return 1
  python3 "$here/adc_test.py" gen-deskew "$dir" "$samples"
  sim "$dir/sim.log" "$dir/obj/tb_adc_if" +dir="$dir" || return 1
  check "$here/adc_test.py" check-deskew "$dir" "$samples"
}

# ----------------------------------------------------------------------------
# Parts
# ----------------------------------------------------------------------------
# FRONT_PARTS selects parts by name, all but ted_level and adc_seeds by default
parts=${FRONT_PARTS:-farrow adc adc_reset adc_reset16 adc_loop_reset adc16 ted}
adc_seeds=${ADC_SEEDS:-1 2 3 4 5 6 7 8 9 10}
for part in $parts; do
  case $part in
    farrow | adc | adc_reset | adc_reset16 | adc_loop_reset | adc16 | ted | ted_level | adc_seeds) ;;
    *)
      echo "FAIL: unknown part $part (farrow, adc, adc_reset, adc_reset16, adc_loop_reset, adc16, ted," \
        "ted_level, adc_seeds)"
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
    adc_reset16) run_adc_reset_narrow 16 || { echo "FAIL: adc_if reset SAMPLES=16"; status=1; } ;;
    adc_loop_reset) run_adc_loop_reset || { echo "FAIL: adc_if loop reset"; status=1; } ;;
    adc16) run_adc_narrow 16 || { echo "FAIL: adc_if SAMPLES=16"; status=1; } ;;
    adc_seeds) run_adc_seeds || { echo "FAIL: adc_if seeds"; status=1; } ;;
    ted)
      run_ted 1024 || { echo "FAIL: ted N=1024"; status=1; }
      run_ted 256 || { echo "FAIL: ted N=256"; status=1; }
      ;;
    ted_level)
      run_ted_level 1024 || { echo "FAIL: ted level N=1024"; status=1; }
      run_ted_level 256 || { echo "FAIL: ted level N=256"; status=1; }
      ;;
  esac
done

if [ $status -ne 0 ]; then
  echo "unit front: FAIL"
  exit 1
fi
echo "unit front: PASS ($parts)"
