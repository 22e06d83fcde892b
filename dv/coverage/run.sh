#!/usr/bin/env bash
# ============================================================================
# run.sh
# Line and branch coverage of the RTL over the unit tests
# ============================================================================
# Usage: dv/coverage/run.sh BUILD_DIR
# Runs every unit test script with BMJ_COVERAGE set, merges the coverage
# files, annotates the sources and reports per unit and in total. Fails when
# a unit script fails, a run left no coverage file, an exclusion matches
# nothing, or the total is under the target for lines or branches.
set -uo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
units=${BMJ_COVERAGE_UNITS:-"fft cd front mimo carrier regs est ram dbp pilot"}
export JOBS=2
export CARRIER_JOBS=2
export PYTHONDONTWRITEBYTECODE=1
cd "$root" || exit 2

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL coverage: $tool not found"
    exit 1
  fi
done

# ----------------------------------------------------------------------------
# Unit tests with coverage
# ----------------------------------------------------------------------------
# Every run starts from an empty folder, so no data of an earlier run is kept.
# With BMJ_COVERAGE_REUSE=1 the data that the unit tests of this same build
# folder wrote under data/ are merged instead, and a unit without data fails.
reuse=${BMJ_COVERAGE_REUSE:-0}
unit_builds="$build/unit"
if [ "$reuse" = 1 ]; then
  # The unit tests built into the unit folder beside this one
  unit_builds="$(dirname "$build")/unit"
  rm -rf "$build/annotate" "$build/merged.dat"
else
  rm -rf "$build/unit" "$build/data" "$build/annotate" "$build/logs" "$build/merged.dat"
fi
mkdir -p "$build/logs" "$build/data"
status=0
inputs=()
for unit in $units; do
  if [ "$reuse" = 1 ]; then
    if [ -s "$build/data/$unit/runs.txt" ]; then
      echo "unit $unit: data of the unit test run"
    else
      echo "unit $unit: FAIL, no coverage data from the unit test run"
      status=1
    fi
    inputs+=(--unit "$unit=$build/data/$unit")
    continue
  fi
  start=$(date +%s)
  if BMJ_COVERAGE="$build/data/$unit" bash "dv/unit/$unit/run.sh" "$build/unit/$unit" \
    > "$build/logs/$unit.log" 2>&1; then
    result=PASS
  else
    result=FAIL
    status=1
  fi
  echo "unit $unit: $result ($(( $(date +%s) - start ))s, log $build/logs/$unit.log)"
  inputs+=(--unit "$unit=$build/data/$unit")
done

# ----------------------------------------------------------------------------
# Point list of the whole RTL
# ----------------------------------------------------------------------------
# The small top level is built with coverage and run for no clock, so every
# point of the RTL is listed, also where no unit test reaches. Its counts are
# set to zero before the merge.
skeleton="$build/skeleton"
rm -rf "$skeleton"
mkdir -p "$skeleton"
if verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style --coverage-line \
  -fno-inline --unroll-count 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -f rtl/top.f --top-module bmj_cde_top -GNUM_CHANNELS=2 -GFFT_POINTS=256 -GDISP_MAX=12000 \
  -Mdir "$skeleton/obj" -o skeleton > "$build/logs/skeleton.log" 2>&1 &&
  "$skeleton/obj/skeleton" "+verilator+coverage+file+$skeleton/small.dat" >> "$build/logs/skeleton.log" 2>&1 &&
  [ -s "$skeleton/small.dat" ]; then
  sed -E "s/' [0-9]+\$/' 0/" "$skeleton/small.dat" > "$skeleton/small_zero.dat"
else
  tail -20 "$build/logs/skeleton.log"
  echo "FAIL coverage: top-level point list"
  exit 1
fi

# ----------------------------------------------------------------------------
# Merge and annotate
# ----------------------------------------------------------------------------
shopt -s nullglob
files=("$build"/data/*/*.dat)
if [ ${#files[@]} -eq 0 ]; then
  echo "FAIL coverage: no coverage files"
  exit 1
fi
if ! verilator_coverage --write "$build/merged.dat" "${files[@]}" "$skeleton/small_zero.dat" \
  > "$build/logs/merge.log" 2>&1; then
  cat "$build/logs/merge.log"
  echo "FAIL coverage: merge"
  exit 1
fi
if ! verilator_coverage --annotate "$build/annotate" --annotate-all --annotate-min 1 "$build/merged.dat" \
  > "$build/logs/annotate.log" 2>&1; then
  cat "$build/logs/annotate.log"
  echo "FAIL coverage: annotate"
  exit 1
fi

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
python3 dv/coverage/report.py --root "$root" --exclusions dv/coverage/exclusions.txt \
  --target 90 --report "$build/report.txt" --builds "$unit_builds" --merged "$build/merged.dat" \
  --skeleton "$skeleton/small_zero.dat" "${inputs[@]}" || status=1
if [ $status -ne 0 ]; then
  echo "coverage: FAIL"
  exit 1
fi
echo "coverage: PASS"
