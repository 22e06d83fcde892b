#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the carrier unit tests
# ============================================================================
# Usage: dv/unit/carrier/run.sh BUILD_FOLDER
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_FOLDER" >&2
  exit 2
fi

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
mkdir -p "$1"
build="$(cd "$1" && pwd)"
here="$root/dv/unit/carrier"
jobs="${CARRIER_JOBS:-2}"

# CARRIER_FILE_LIST replaces rtl/carrier.f, for a copy with a planted fault
list="${CARRIER_FILE_LIST:-rtl/carrier.f}"

# Coverage options when BMJ_COVERAGE is set
source "$root/dv/coverage/hooks.sh"

# CARRIER_PARTS selects the tests by name, all five by default
parts="${CARRIER_PARTS:-fec fec_reset foe bps cordic}"
for unit in $parts; do
  case "$unit" in
    fec | fec_reset | foe | bps | cordic) ;;
    *)
      echo "unknown part $unit (fec, fec_reset, foe, bps, cordic)" >&2
      exit 1
      ;;
  esac
done
if [ -z "${parts// /}" ]; then
  echo "no part selected" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# The search unit is large, so loops stay loops in the generated model and
# the C++ is compiled without optimization. The run is short either way.
build_tb() {
  local unit="$1"
  shift
  (cd "$root" && verilator --binary --timing --assert -j "$jobs" -Wno-fatal \
    -I"$here" "$here/carrier.vlt" -f "$list" rtl/chk/bmj_foe_chk.sv rtl/chk/bmj_bps_chk.sv \
    rtl/chk/bmj_fec_framer_chk.sv "$here/tb_carrier_$unit.sv" \
    --top-module "tb_carrier_$unit" -Mdir "$build/obj_$unit" -o "tb_$unit" \
    --unroll-count 2 --unroll-stmts 30 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" "$@" "${cov_opts[@]}") \
    > "$build/build_$unit.log" 2>&1 || {
      tail -40 "$build/build_$unit.log" >&2
      echo "build of tb_carrier_$unit failed" >&2
      return 1
    }
  cov_wrap "$build/obj_$unit/tb_$unit"
}

status=0
for unit in $parts; do
  build_tb "$unit" || status=1
  # test_bps.py also runs the phase search's reset testbench
  if [ "$unit" = bps ]; then
    build_tb bps_reset || status=1
  fi
done
if [ "$status" -ne 0 ]; then
  exit 1
fi

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# The framer's reset test runs on three seeds from random initial state. It
# exits 1 on a failed check, and a run killed by a signal is no check.
test_fec_reset() {
  local seed run=0 result=0
  for seed in 1 2 3; do
    run=0
    "$build/obj_fec_reset/tb_fec_reset" +seed="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 > "$build/fec_reset_seed$seed.log" 2>&1 || run=$?
    grep -h "reset test" "$build/fec_reset_seed$seed.log" | sed "s/^/seed $seed: /" || true
    if [ "$run" -ne 0 ]; then
      { grep -m 10 '^ERROR' "$build/fec_reset_seed$seed.log" || true
        grep -m 1 'Assertion failed' "$build/fec_reset_seed$seed.log" || true; } |
        sed "s/^/seed $seed: /"
      if [ "$run" -ge 128 ] || ! grep -q 'reset test FAILED\|Assertion failed' \
        "$build/fec_reset_seed$seed.log"; then
        result=2
      elif [ "$result" -eq 0 ]; then
        result=1
      fi
    elif ! grep -q 'reset test PASSED' "$build/fec_reset_seed$seed.log"; then
      result=2
    fi
  done
  return "$result"
}

cd "$here"
for unit in $parts; do
  # The tests exit with 1 on a failed check, which prints the line that the
  # mutant runner counts as a kill
  test_status=0
  if [ "$unit" = fec_reset ]; then
    test_fec_reset || test_status=$?
  else
    python3 "test_$unit.py" "$build" || test_status=$?
  fi
  if [ "$test_status" -eq 1 ]; then
    echo "TB CHECK FAILED: $unit"
    status=1
  elif [ "$test_status" -ne 0 ]; then
    echo "$unit test failed with exit status $test_status" >&2
    status=1
  fi
done

if [ "$status" -eq 0 ]; then
  echo "carrier unit tests passed ($parts)"
fi
exit "$status"
