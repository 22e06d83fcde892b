#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the backpropagation unit testbench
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

# DBP_CASES selects cases by name, all by default
all_cases="nominal limits saturation enable reset invalid mean_range"
cases=${DBP_CASES:-$all_cases}
for case in $cases; do
  case " $all_cases " in
    *" $case "*) ;;
    *)
      echo "FAIL: unknown case $case ($all_cases)"
      exit 1
      ;;
  esac
done
if [ -z "${cases// /}" ]; then
  echo "FAIL: no case selected"
  exit 1
fi

# ----------------------------------------------------------------------------
# Build and run at one width
# ----------------------------------------------------------------------------
# Every flop starts from a random value, so nothing may rely on an initial
# value. A failed check prints TB CHECK FAILED, which the mutant runner
# counts as a kill. An exit on a signal is a crash and prints no such line.
# Every case runs, so one failure hides no other.
failed=0
seed=1

# run_width SAMPLES CASE...
run_width() {
  local samples=$1
  shift
  local dir="$build/samples$samples"
  mkdir -p "$dir/obj"
  (cd "$root" && verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -O2 --top-module tb_dbp -GSAMPLES="$samples" \
    -Mdir "$dir/obj" -o tb_dbp "${cov_opts[@]}" -f rtl/dbp.f rtl/chk/bmj_dbp_chk.sv \
    dv/unit/dbp/tb_dbp.sv) > "$dir/build.log" 2>&1 || {
    tail -40 "$dir/build.log"
    echo "FAIL: build SAMPLES=$samples"
    failed=1
    return 0
  }
  cov_wrap "$dir/obj/tb_dbp"
  python3 "$here/dbp_test.py" gen "$dir" --samples "$samples" "$@"

  local case status
  for case in "$@"; do
    status=0
    # shellcheck disable=SC2046
    "$dir/obj/tb_dbp" +dir="$dir/$case" $(cat "$dir/$case/dbp_args.txt") +verilator+rand+reset+2 \
      +verilator+seed+$seed > "$dir/$case/sim.log" 2>&1 || status=$?
    seed=$((seed + 1))
    if [ $status -ne 0 ]; then
      tail -20 "$dir/$case/sim.log"
      if [ $status -lt 128 ]; then
        echo "TB CHECK FAILED: $case SAMPLES=$samples simulation exit status $status"
      else
        echo "FAIL: $case SAMPLES=$samples simulation exit status $status"
      fi
      failed=1
      continue
    fi
    status=0
    python3 "$here/dbp_test.py" check "$dir" --samples "$samples" "$case" || status=$?
    if [ $status -ne 0 ]; then
      if [ $status -eq 1 ]; then
        echo "TB CHECK FAILED: $case SAMPLES=$samples against the model"
      else
        echo "FAIL: $case SAMPLES=$samples check exit status $status"
      fi
      failed=1
    fi
  done
}

# ----------------------------------------------------------------------------
# Widths
# ----------------------------------------------------------------------------
# The shipped width runs every selected case. The narrowest width that the
# unit document allows, where the filter reaches across a whole word, runs
# them too but the long mean_range case.
# shellcheck disable=SC2086
run_width 128 $cases
narrow=${cases//mean_range/}
if [ -n "${narrow// /}" ]; then
  # shellcheck disable=SC2086
  run_width 8 $narrow
fi

if [ $failed -ne 0 ]; then
  echo "unit dbp: FAIL"
  exit 1
fi
echo "unit dbp: PASS ($cases; SAMPLES=8: ${narrow:-none})"
